[tasks]
offer
queue
entries
slots
tracker
count

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
offer: read_slang -D SFL_FORMAL -D SFL_FORMAL_OFFER -D SYNTHESIS sfl_pkg.sv sfl_fifo.sv sfl_ram_1r1w.sv sfl_wbb.sv sfl_count_tree.sv sfl_wbb_life_chk.sv sfl_wbb_fv.sv --top sfl_wbb_fv
queue: read_slang -D SFL_FORMAL -D SFL_FORMAL_QUEUE -D SYNTHESIS sfl_pkg.sv sfl_fifo.sv sfl_ram_1r1w.sv sfl_wbb.sv sfl_count_tree.sv sfl_wbb_life_chk.sv sfl_wbb_fv.sv --top sfl_wbb_fv
entries: read_slang -D SFL_FORMAL -D SFL_FORMAL_ENTRIES -D SYNTHESIS sfl_pkg.sv sfl_fifo.sv sfl_ram_1r1w.sv sfl_wbb.sv sfl_count_tree.sv sfl_wbb_life_chk.sv sfl_wbb_fv.sv --top sfl_wbb_fv
slots: read_slang -D SFL_FORMAL -D SYNTHESIS sfl_pkg.sv sfl_fifo.sv sfl_ram_1r1w.sv sfl_wbb.sv sfl_count_tree.sv sfl_wbb_life_chk.sv sfl_wbb_fv.sv --top sfl_wbb_fv
tracker: read_slang -D SFL_FORMAL -D SFL_FORMAL_TRACKER -D SYNTHESIS sfl_pkg.sv sfl_fifo.sv sfl_ram_1r1w.sv sfl_wbb.sv sfl_count_tree.sv sfl_wbb_life_chk.sv sfl_wbb_fv.sv --top sfl_wbb_fv
count: read_slang -D SFL_FORMAL -D SFL_FORMAL_COUNT -D SYNTHESIS sfl_pkg.sv sfl_fifo.sv sfl_ram_1r1w.sv sfl_wbb.sv sfl_count_tree.sv sfl_wbb_life_chk.sv sfl_wbb_fv.sv --top sfl_wbb_fv
prep -top sfl_wbb_fv

[files]
rtl/sfl_pkg.sv
rtl/common/sfl_fifo.sv
rtl/common/sfl_ram_1r1w.sv
rtl/wbb/sfl_wbb.sv
dv/formal/sfl_count_tree.sv
dv/formal/sfl_wbb_life_chk.sv
dv/formal/sfl_wbb_fv.sv
