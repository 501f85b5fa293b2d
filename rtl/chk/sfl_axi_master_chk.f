-f rtl/chk/common_chk.f
rtl/chk/sfl_axi_master_chk.sv
