--top-module tb_sfl_rr_arb
-f rtl/common.f
-f rtl/chk/common_chk.f
dv/unit/arb/tb_sfl_rr_arb_case.sv
dv/unit/arb/tb_sfl_rr_arb.sv
