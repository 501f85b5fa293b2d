rtl/sfl_pkg.sv
-f rtl/common.f
rtl/repl/sfl_sampler.sv
