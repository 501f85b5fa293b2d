rtl/repl/sfl_victim_sel.sv
rtl/repl/sfl_predictor.sv
rtl/repl/sfl_sampler.sv
