-f rtl/chk/common_chk.f
rtl/chk/sfl_predictor_chk.sv
