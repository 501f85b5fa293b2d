rtl/common/sfl_secded_pkg.sv
rtl/common/sfl_secded_enc.sv
rtl/common/sfl_secded_dec.sv
rtl/common/sfl_ram_1p.sv
rtl/common/sfl_ram_1r1w.sv
rtl/common/sfl_fifo.sv
rtl/common/sfl_rr_arb.sv
rtl/common/sfl_age_matrix.sv
rtl/common/sfl_rst_sync.sv
