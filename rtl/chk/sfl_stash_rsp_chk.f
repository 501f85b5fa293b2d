-f rtl/chk/common_chk.f
rtl/chk/sfl_stash_rsp_chk.sv
