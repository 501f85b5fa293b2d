--top-module tb_sfl_sampler
-f rtl/common.f
-f rtl/chk/common_chk.f
rtl/sfl_pkg.sv
rtl/repl/sfl_predictor.sv
rtl/repl/sfl_sampler.sv
rtl/chk/sfl_predictor_chk.sv
rtl/chk/sfl_sampler_chk.sv
dv/unit/predictor/tb_sfl_sampler.sv
