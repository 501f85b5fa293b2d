rtl/rsp/sfl_rsp_queue.sv
rtl/rsp/sfl_stash_rsp.sv
