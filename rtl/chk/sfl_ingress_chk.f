-f rtl/chk/common_chk.f
rtl/chk/sfl_ingress_chk.sv
