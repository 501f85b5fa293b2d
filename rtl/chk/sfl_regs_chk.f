-f rtl/chk/common_chk.f
rtl/chk/sfl_regs_chk.sv
