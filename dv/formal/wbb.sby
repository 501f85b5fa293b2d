[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 12

[engines]
bmc: abc bmc3

[script]
read_slang -D SFL_FORMAL -D SYNTHESIS sfl_pkg.sv sfl_fifo.sv sfl_ram_1r1w.sv sfl_wbb.sv sfl_wbb_life_chk.sv sfl_wbb_fv.sv --top sfl_wbb_fv
prep -top sfl_wbb_fv

[files]
rtl/sfl_pkg.sv
rtl/common/sfl_fifo.sv
rtl/common/sfl_ram_1r1w.sv
rtl/wbb/sfl_wbb.sv
dv/formal/sfl_wbb_life_chk.sv
dv/formal/sfl_wbb_fv.sv
