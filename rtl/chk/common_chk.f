rtl/chk/sfl_fifo_chk.sv
rtl/chk/sfl_rr_arb_chk.sv
rtl/chk/sfl_age_matrix_chk.sv
rtl/chk/sfl_ram_1p_chk.sv
rtl/chk/sfl_ram_1r1w_chk.sv
