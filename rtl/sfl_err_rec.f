rtl/sfl_pkg.sv
-f rtl/common.f
rtl/regs/sfl_err_rec.sv
