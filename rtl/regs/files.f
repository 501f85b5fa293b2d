rtl/regs/sfl_regs.sv
rtl/regs/sfl_err_rec.sv
