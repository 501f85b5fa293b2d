rtl/wbb/sfl_wbb.sv
