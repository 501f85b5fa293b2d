-f rtl/chk/common_chk.f
rtl/chk/sfl_err_rec_chk.sv
