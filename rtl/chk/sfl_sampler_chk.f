-f rtl/chk/common_chk.f
rtl/chk/sfl_sampler_chk.sv
