--top-module tb_sfl_regs
-f rtl/common.f
-f rtl/chk/common_chk.f
rtl/sfl_pkg.sv
rtl/regs/sfl_regs.sv
rtl/regs/sfl_err_rec.sv
rtl/chk/sfl_regs_chk.sv
rtl/chk/sfl_err_rec_chk.sv
dv/unit/regs/tb_sfl_regs.sv
