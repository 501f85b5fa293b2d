-f rtl/chk/common_chk.f
rtl/chk/sfl_ingress_chk.sv
rtl/chk/sfl_tag_pipe_chk.sv
rtl/chk/sfl_victim_sel_chk.sv
rtl/chk/sfl_predictor_chk.sv
rtl/chk/sfl_sampler_chk.sv
rtl/chk/sfl_partition_ctrl_chk.sv
rtl/chk/sfl_data_array_chk.sv
rtl/chk/sfl_mshr_chk.sv
rtl/chk/sfl_wbb_chk.sv
rtl/chk/sfl_axi_master_chk.sv
rtl/chk/sfl_stash_rsp_chk.sv
rtl/chk/sfl_regs_chk.sv
rtl/chk/sfl_err_rec_chk.sv
rtl/chk/sfl_maint_chk.sv
rtl/chk/sfl_slice_own_chk.sv
rtl/chk/sfl_slice_copy_chk.sv
