--top-module tb_sfl_stash_rsp
rtl/lint/verilator.vlt
rtl/sfl_pkg.sv
-f rtl/common.f
-f rtl/chk/common_chk.f
rtl/rsp/sfl_rsp_queue.sv
rtl/rsp/sfl_stash_rsp.sv
rtl/chk/sfl_stash_rsp_chk.sv
dv/unit/stash_rsp/tb_sfl_stash_rsp.sv
