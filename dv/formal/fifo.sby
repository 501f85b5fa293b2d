[tasks]
depth4
depth3
depth1

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -D SFL_FORMAL -D SYNTHESIS -G DEPTH=4 -G WIDTH=3 sfl_fifo.sv sfl_fifo_order_chk.sv sfl_fifo_fv.sv --top sfl_fifo_fv
depth3: read_slang -D SFL_FORMAL -D SYNTHESIS -G DEPTH=3 -G WIDTH=3 sfl_fifo.sv sfl_fifo_order_chk.sv sfl_fifo_fv.sv --top sfl_fifo_fv
depth1: read_slang -D SFL_FORMAL -D SYNTHESIS -G DEPTH=1 -G WIDTH=3 sfl_fifo.sv sfl_fifo_order_chk.sv sfl_fifo_fv.sv --top sfl_fifo_fv
prep -top sfl_fifo_fv

[files]
rtl/common/sfl_fifo.sv
dv/formal/sfl_fifo_order_chk.sv
dv/formal/sfl_fifo_fv.sv
