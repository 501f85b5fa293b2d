// Top level of one system-cache slice.

module sfl_slice
  import sfl_pkg::*;
#(
    parameter int unsigned AxiIdBits = AxiIdBitsDefault
) (
    input logic clk,
    input logic rst_n,

    // MESH REQUEST
    input  logic                     mesh_req_valid,
    input  logic [   OpcodeBits-1:0] mesh_req_opcode,
    input  logic [ LineAddrBits-1:0] mesh_req_addr,
    input  logic [    TxnIdBits-1:0] mesh_req_txn_id,
    input  logic [     PartBits-1:0] mesh_req_partition,
    input  logic                     mesh_req_prefetch,
    input  logic [SignatureBits-1:0] mesh_req_signature,
    output logic                     slice_req_credit,

    // MESH WRITE DATA
    input  logic                 mesh_wdata_valid,
    input  logic [TxnIdBits-1:0] mesh_wdata_txn_id,
    input  logic [ LineBits-1:0] mesh_wdata_data,
    input  logic [LineBytes-1:0] mesh_wdata_byte_en,
    input  logic [ Granules-1:0] mesh_wdata_poison,
    output logic                 slice_wdata_credit,

    // MESH RESPONSE
    output logic                 slice_rsp_valid,
    output logic                 slice_rsp_opcode,
    output logic [TxnIdBits-1:0] slice_rsp_txn_id,
    output logic [ LineBits-1:0] slice_rsp_data,
    output logic [ Granules-1:0] slice_rsp_poison,
    output logic                 slice_rsp_status,
    input  logic                 mesh_rsp_credit,

    // AXI4 READ ADDRESS
    output logic                    axi_arvalid,
    input  logic                    axi_arready,
    output logic [   AxiIdBits-1:0] axi_arid,
    output logic [PhysAddrBits-1:0] axi_araddr,
    output logic [             7:0] axi_arlen,
    output logic [             2:0] axi_arsize,
    output logic [             1:0] axi_arburst,
    output logic [             3:0] axi_arcache,
    output logic [             2:0] axi_arprot,

    // AXI4 READ DATA
    input  logic                 axi_rvalid,
    output logic                 axi_rready,
    input  logic [AxiIdBits-1:0] axi_rid,
    input  logic [ LineBits-1:0] axi_rdata,
    input  logic [          1:0] axi_rresp,
    input  logic                 axi_rlast,
    input  logic [ Granules-1:0] axi_ruser,

    // AXI4 WRITE ADDRESS
    output logic                    axi_awvalid,
    input  logic                    axi_awready,
    output logic [   AxiIdBits-1:0] axi_awid,
    output logic [PhysAddrBits-1:0] axi_awaddr,
    output logic [             7:0] axi_awlen,
    output logic [             2:0] axi_awsize,
    output logic [             1:0] axi_awburst,
    output logic [             3:0] axi_awcache,
    output logic [             2:0] axi_awprot,

    // AXI4 WRITE DATA
    output logic                 axi_wvalid,
    input  logic                 axi_wready,
    output logic [ LineBits-1:0] axi_wdata,
    output logic [LineBytes-1:0] axi_wstrb,
    output logic                 axi_wlast,
    output logic [ Granules-1:0] axi_wuser,

    // AXI4 WRITE RESPONSE
    input  logic                 axi_bvalid,
    output logic                 axi_bready,
    input  logic [AxiIdBits-1:0] axi_bid,
    input  logic [          1:0] axi_bresp,

    // APB4
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    output logic slice_irq
);

  // RESET
  logic rst_sync_n;

  sfl_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // CONFIGURATION AND STATUS
  cfg_t                                                      regs_cfg;
  cfg_live_t                                                 regs_cfg_live;
  logic                                                      regs_pipe_commit_req;
  logic                                                      pipe_regs_commit_ack;
  maint_cmd_t                                                regs_maint_cmd;
  maint_status_t                                             maint_status;
  logic                                                      pred_srrip_force;
  logic                                                      regs_pred_force_clear;
  err_status_t                                               err_regs_status;
  err_ctrl_t                                                 regs_err_ctrl;
  occupancy_t        [    Partitions-1:0]                    part_regs_occupancy;
  logic              [    Partitions-1:0][MissCountBits-1:0] part_regs_misses;
  logic              [    Partitions-1:0][ SelectorBits-1:0] part_regs_selectors;

  // ISSUE SLOT AND PIPELINE CONTROL
  pipe_op_t                                                  ingress_pipe_op_p0;
  req_outcome_t                                              pipe_ingress_outcome_p3;
  maint_outcome_t                                            pipe_maint_outcome_p3;
  logic                                                      pipe_ingress_hold;
  starve_hold_t                                              ingress_pipe_starve;
  logic                                                      pipe_stall;
  logic                                                      data_pipe_stall_req;
  logic                                                      ingress_pipe_stall_req;
  logic                                                      maint_ingress_op_valid;
  maint_op_t                                                 maint_ingress_op;
  logic                                                      ingress_maint_op_taken;
  logic                                                      maint_ingress_init_done;
  wake_t                                                     wake;

  // WRITE-DATA BUFFER
  wdb_ref_t                                                  data_ingress_wdb_read_p4;
  wdb_ref_t                                                  data_ingress_wdb_free_p5;
  wdb_ref_t                                                  mshr_ingress_wdb_read;
  logic                                                      ingress_mshr_wdb_grant;
  wdb_ref_t                                                  mshr_ingress_wdb_free;
  wdb_data_t                                                 ingress_wdb_rdata;

  // TAG PIPELINE TO ITS NEIGHBOURS
  logic              [    OpcodeBits-1:0]                    pipe_rsp_opcode_p0;
  part_t                                                     pipe_rsp_partition_p0;
  part_t                                                     rsp_pipe_partition_p1;
  logic                                                      pipe_rsp_slot_reserve_p0;
  logic                                                      pipe_rsp_slot_release_p3;
  logic                                                      rsp_pipe_slot_available;
  mshr_lookup_req_t                                          pipe_mshr_lookup_p1;
  mshr_lookup_t                                              mshr_pipe_lookup_p1;
  mshr_check_t                                               pipe_mshr_check_p2;
  logic                                                      mshr_pipe_join_ok_p3;
  mshr_cmd_t                                                 pipe_mshr_cmd_p3;
  mshr_index_t                                               mshr_pipe_free_index;
  logic              [        MshrBits:0]                    mshr_pipe_free_count;
  lookup_t                                                   pipe_wbb_lookup_p0;
  tracker_lookup_t                                           wbb_pipe_lookup_p1;
  wbb_free_t                                                 wbb_pipe_free;
  wb_alloc_t                                                 pipe_wbb_alloc_p3;
  data_cmd_t                                                 pipe_data_cmd_p3;
  victim_req_t                                               pipe_victim_req_p2;
  victim_result_t                                            victim_pipe_result_p3;
  occupancy_update_t                                         pipe_part_update_p3;
  partition_flags_t                                          part_flags;
  pred_lookup_t                                              pipe_pred_lookup_p1;
  pred_row_data_t                                            pred_pipe_row_p2;
  sampler_access_t                                           pipe_sampler_access_p3;

  // DATA, FILL AND WRITE-BACK PATHS
  logic                                                      data_rsp_push_valid_p6;
  rsp_t                                                      data_rsp_push_p6;
  wb_data_t                                                  data_wbb_data_p6;
  fill_write_t                                               mshr_data_fill;
  logic                                                      data_mshr_fill_ready;
  logic                                                      mshr_rsp_fill_push_valid;
  rsp_t                                                      mshr_rsp_fill_push;
  logic                                                      rsp_mshr_fill_freed;
  logic                                                      rsp_hit_slot_freed;
  logic              [         Mshrs-1:0]                    mshr_freed;
  logic                                                      mshr_any_free;
  logic              [TrackerEntries-1:0]                    wbb_tracker_busy;
  logic              [TrackerEntries-1:0]                    wbb_tracker_freed;
  logic              [TrackerEntries-1:0]                    wbb_tracker_error;
  logic                                                      wbb_any_free;

  // AXI MASTER CLIENTS
  logic                                                      mshr_axi_read_req_valid;
  axi_read_req_t                                             mshr_axi_read_req;
  logic                                                      axi_mshr_read_req_ready;
  logic                                                      axi_mshr_read_rsp_valid;
  axi_read_rsp_t                                             axi_mshr_read_rsp;
  logic                                                      mshr_axi_read_rsp_ready;
  logic                                                      axi_mshr_accept_valid;
  mshr_index_t                                               axi_mshr_accept_tag;
  logic                                                      wbb_axi_write_req_valid;
  axi_write_req_t                                            wbb_axi_write_req;
  logic                                                      axi_wbb_write_req_ready;
  logic                                                      axi_wbb_write_rsp_valid;
  axi_write_rsp_t                                            axi_wbb_write_rsp;

  // PREDICTOR, SAMPLER AND MAINTENANCE
  train_t                                                    sampler_pred_train;
  logic                                                      pred_sampler_train_ready;
  pred_flush_t                                               maint_pred_flush;
  logic                                                      pred_maint_flush_done;
  logic                                                      pred_init_done;
  logic                                                      sampler_init_done;
  sampler_drops_t                                            sampler_regs_drops;
  logic                                                      maint_sampler_rotate;

  // ERRORS
  err_event_t        [    ErrSources-1:0]                    err_events;

  // RETRY WAKE-UP EVENTS
  assign wake.mshr_freed     = mshr_freed;
  assign wake.tracker_freed  = wbb_tracker_freed;
  assign wake.any_mshr_free  = mshr_any_free;
  assign wake.any_wb_free    = wbb_any_free;
  assign wake.hit_slot_freed = rsp_hit_slot_freed;

  // INGRESS ARBITER
  sfl_ingress u_ingress (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .mesh_req_valid          (mesh_req_valid),
      .mesh_req_opcode         (mesh_req_opcode),
      .mesh_req_addr           (mesh_req_addr),
      .mesh_req_txn_id         (mesh_req_txn_id),
      .mesh_req_partition      (mesh_req_partition),
      .mesh_req_prefetch       (mesh_req_prefetch),
      .mesh_req_signature      (mesh_req_signature),
      .slice_req_credit        (slice_req_credit),
      .mesh_wdata_valid        (mesh_wdata_valid),
      .mesh_wdata_txn_id       (mesh_wdata_txn_id),
      .mesh_wdata_data         (mesh_wdata_data),
      .mesh_wdata_byte_en      (mesh_wdata_byte_en),
      .mesh_wdata_poison       (mesh_wdata_poison),
      .slice_wdata_credit      (slice_wdata_credit),
      .maint_ingress_init_done (maint_ingress_init_done),
      .maint_ingress_op_valid  (maint_ingress_op_valid),
      .maint_ingress_op        (maint_ingress_op),
      .ingress_maint_op_taken  (ingress_maint_op_taken),
      .pipe_ingress_hold       (pipe_ingress_hold),
      .pipe_stall              (pipe_stall),
      .ingress_pipe_op_p0      (ingress_pipe_op_p0),
      .pipe_ingress_outcome_p3 (pipe_ingress_outcome_p3),
      .wake                    (wake),
      .ingress_pipe_starve     (ingress_pipe_starve),
      .data_ingress_wdb_read_p4(data_ingress_wdb_read_p4),
      .data_ingress_wdb_free_p5(data_ingress_wdb_free_p5),
      .mshr_ingress_wdb_read   (mshr_ingress_wdb_read),
      .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
      .mshr_ingress_wdb_free   (mshr_ingress_wdb_free),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .ingress_pipe_stall_req  (ingress_pipe_stall_req),
      .ingress_err_event       (err_events[ErrSrcIngress]),
      .ingress_req_err_event   (err_events[ErrSrcIngressReq])
  );

  // TAG PIPELINE
  sfl_tag_pipe u_tag_pipe (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .cfg                     (regs_cfg),
      .regs_pipe_commit_req    (regs_pipe_commit_req),
      .pipe_regs_commit_ack    (pipe_regs_commit_ack),
      .maint_status            (maint_status),
      .pred_srrip_force        (pred_srrip_force),
      .ingress_pipe_op_p0      (ingress_pipe_op_p0),
      .pipe_ingress_outcome_p3 (pipe_ingress_outcome_p3),
      .pipe_maint_outcome_p3   (pipe_maint_outcome_p3),
      .pipe_ingress_hold       (pipe_ingress_hold),
      .ingress_pipe_starve     (ingress_pipe_starve),
      .data_pipe_stall_req     (data_pipe_stall_req),
      .ingress_pipe_stall_req  (ingress_pipe_stall_req),
      .pipe_stall              (pipe_stall),
      .pipe_rsp_opcode_p0      (pipe_rsp_opcode_p0),
      .pipe_rsp_partition_p0   (pipe_rsp_partition_p0),
      .rsp_pipe_partition_p1   (rsp_pipe_partition_p1),
      .pipe_rsp_slot_reserve_p0(pipe_rsp_slot_reserve_p0),
      .pipe_rsp_slot_release_p3(pipe_rsp_slot_release_p3),
      .rsp_pipe_slot_available (rsp_pipe_slot_available),
      .pipe_mshr_lookup_p1     (pipe_mshr_lookup_p1),
      .mshr_pipe_lookup_p1     (mshr_pipe_lookup_p1),
      .pipe_mshr_check_p2      (pipe_mshr_check_p2),
      .mshr_pipe_join_ok_p3    (mshr_pipe_join_ok_p3),
      .pipe_mshr_cmd_p3        (pipe_mshr_cmd_p3),
      .mshr_pipe_free_index    (mshr_pipe_free_index),
      .mshr_pipe_free_count    (mshr_pipe_free_count),
      .pipe_wbb_lookup_p0      (pipe_wbb_lookup_p0),
      .wbb_pipe_lookup_p1      (wbb_pipe_lookup_p1),
      .wbb_pipe_free           (wbb_pipe_free),
      .pipe_wbb_alloc_p3       (pipe_wbb_alloc_p3),
      .pipe_data_cmd_p3        (pipe_data_cmd_p3),
      .pipe_victim_req_p2      (pipe_victim_req_p2),
      .victim_pipe_result_p3   (victim_pipe_result_p3),
      .pipe_part_update_p3     (pipe_part_update_p3),
      .part_flags              (part_flags),
      .pipe_pred_lookup_p1     (pipe_pred_lookup_p1),
      .pred_pipe_row_p2        (pred_pipe_row_p2),
      .pipe_sampler_access_p3  (pipe_sampler_access_p3),
      .wake                    (wake),
      .pipe_err_event          (err_events[ErrSrcTagPipe])
  );

  // VICTIM SELECTOR
  sfl_victim_sel u_victim_sel (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .pipe_stall           (pipe_stall),
      .cfg                  (regs_cfg),
      .part_flags           (part_flags),
      .pipe_part_update_p3  (pipe_part_update_p3),
      .pipe_victim_req_p2   (pipe_victim_req_p2),
      .victim_pipe_result_p3(victim_pipe_result_p3)
  );

  // PARTITION CONTROLLER
  sfl_partition_ctrl u_partition_ctrl (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cfg                (regs_cfg),
      .pipe_part_update_p3(pipe_part_update_p3),
      .part_flags         (part_flags),
      .part_regs_occupancy(part_regs_occupancy),
      .part_regs_misses   (part_regs_misses),
      .part_regs_selectors(part_regs_selectors)
  );

  // DATA ARRAY
  sfl_data_array u_data_array (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .pipe_stall              (pipe_stall),
      .pipe_data_cmd_p3        (pipe_data_cmd_p3),
      .data_pipe_stall_req     (data_pipe_stall_req),
      .data_ingress_wdb_read_p4(data_ingress_wdb_read_p4),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .data_ingress_wdb_free_p5(data_ingress_wdb_free_p5),
      .data_rsp_push_valid_p6  (data_rsp_push_valid_p6),
      .data_rsp_push_p6        (data_rsp_push_p6),
      .data_wbb_data_p6        (data_wbb_data_p6),
      .mshr_data_fill          (mshr_data_fill),
      .data_mshr_fill_ready    (data_mshr_fill_ready),
      .data_err_event          (err_events[ErrSrcData])
  );

  // MSHRS AND FILL ENGINE
  sfl_mshr u_mshr (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .pipe_mshr_lookup_p1     (pipe_mshr_lookup_p1),
      .mshr_pipe_lookup_p1     (mshr_pipe_lookup_p1),
      .pipe_mshr_check_p2      (pipe_mshr_check_p2),
      .mshr_pipe_join_ok_p3    (mshr_pipe_join_ok_p3),
      .pipe_mshr_cmd_p3        (pipe_mshr_cmd_p3),
      .mshr_pipe_free_index    (mshr_pipe_free_index),
      .mshr_pipe_free_count    (mshr_pipe_free_count),
      .mshr_axi_read_req_valid (mshr_axi_read_req_valid),
      .mshr_axi_read_req       (mshr_axi_read_req),
      .axi_mshr_read_req_ready (axi_mshr_read_req_ready),
      .axi_mshr_read_rsp_valid (axi_mshr_read_rsp_valid),
      .axi_mshr_read_rsp       (axi_mshr_read_rsp),
      .mshr_axi_read_rsp_ready (mshr_axi_read_rsp_ready),
      .axi_mshr_accept_valid   (axi_mshr_accept_valid),
      .axi_mshr_accept_tag     (axi_mshr_accept_tag),
      .mshr_ingress_wdb_read   (mshr_ingress_wdb_read),
      .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .mshr_ingress_wdb_free   (mshr_ingress_wdb_free),
      .mshr_data_fill          (mshr_data_fill),
      .data_mshr_fill_ready    (data_mshr_fill_ready),
      .mshr_rsp_fill_push_valid(mshr_rsp_fill_push_valid),
      .mshr_rsp_fill_push      (mshr_rsp_fill_push),
      .rsp_mshr_fill_freed     (rsp_mshr_fill_freed),
      .mshr_freed              (mshr_freed),
      .mshr_any_free           (mshr_any_free)
  );

  // WRITE-BACK BUFFER AND WRITE TRACKER
  sfl_wbb u_wbb (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .pipe_stall             (pipe_stall),
      .pipe_wbb_lookup_p0     (pipe_wbb_lookup_p0),
      .wbb_pipe_lookup_p1     (wbb_pipe_lookup_p1),
      .wbb_pipe_free          (wbb_pipe_free),
      .pipe_wbb_alloc_p3      (pipe_wbb_alloc_p3),
      .data_wbb_data_p6       (data_wbb_data_p6),
      .wbb_axi_write_req_valid(wbb_axi_write_req_valid),
      .wbb_axi_write_req      (wbb_axi_write_req),
      .axi_wbb_write_req_ready(axi_wbb_write_req_ready),
      .axi_wbb_write_rsp_valid(axi_wbb_write_rsp_valid),
      .axi_wbb_write_rsp      (axi_wbb_write_rsp),
      .wbb_tracker_busy       (wbb_tracker_busy),
      .wbb_tracker_freed      (wbb_tracker_freed),
      .wbb_tracker_error      (wbb_tracker_error),
      .wbb_any_free           (wbb_any_free)
  );

  // AXI4 MASTER
  sfl_axi_master #(
      .AxiIdBits(AxiIdBits)
  ) u_axi_master (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .mshr_axi_read_req_valid(mshr_axi_read_req_valid),
      .mshr_axi_read_req      (mshr_axi_read_req),
      .axi_mshr_read_req_ready(axi_mshr_read_req_ready),
      .axi_mshr_read_rsp_valid(axi_mshr_read_rsp_valid),
      .axi_mshr_read_rsp      (axi_mshr_read_rsp),
      .mshr_axi_read_rsp_ready(mshr_axi_read_rsp_ready),
      .axi_mshr_accept_valid  (axi_mshr_accept_valid),
      .axi_mshr_accept_tag    (axi_mshr_accept_tag),
      .wbb_axi_write_req_valid(wbb_axi_write_req_valid),
      .wbb_axi_write_req      (wbb_axi_write_req),
      .axi_wbb_write_req_ready(axi_wbb_write_req_ready),
      .axi_wbb_write_rsp_valid(axi_wbb_write_rsp_valid),
      .axi_wbb_write_rsp      (axi_wbb_write_rsp),
      .axi_arvalid            (axi_arvalid),
      .axi_arready            (axi_arready),
      .axi_arid               (axi_arid),
      .axi_araddr             (axi_araddr),
      .axi_arlen              (axi_arlen),
      .axi_arsize             (axi_arsize),
      .axi_arburst            (axi_arburst),
      .axi_arcache            (axi_arcache),
      .axi_arprot             (axi_arprot),
      .axi_rvalid             (axi_rvalid),
      .axi_rready             (axi_rready),
      .axi_rid                (axi_rid),
      .axi_rdata              (axi_rdata),
      .axi_rresp              (axi_rresp),
      .axi_rlast              (axi_rlast),
      .axi_ruser              (axi_ruser),
      .axi_awvalid            (axi_awvalid),
      .axi_awready            (axi_awready),
      .axi_awid               (axi_awid),
      .axi_awaddr             (axi_awaddr),
      .axi_awlen              (axi_awlen),
      .axi_awsize             (axi_awsize),
      .axi_awburst            (axi_awburst),
      .axi_awcache            (axi_awcache),
      .axi_awprot             (axi_awprot),
      .axi_wvalid             (axi_wvalid),
      .axi_wready             (axi_wready),
      .axi_wdata              (axi_wdata),
      .axi_wstrb              (axi_wstrb),
      .axi_wlast              (axi_wlast),
      .axi_wuser              (axi_wuser),
      .axi_bvalid             (axi_bvalid),
      .axi_bready             (axi_bready),
      .axi_bid                (axi_bid),
      .axi_bresp              (axi_bresp),
      .axi_read_err_event     (err_events[ErrSrcAxiRead]),
      .axi_write_err_event    (err_events[ErrSrcAxiWrite])
  );

  // PREDICTOR
  sfl_predictor u_predictor (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .cfg_live                (regs_cfg_live),
      .pipe_pred_lookup_p1     (pipe_pred_lookup_p1),
      .pred_pipe_row_p2        (pred_pipe_row_p2),
      .sampler_pred_train      (sampler_pred_train),
      .pred_sampler_train_ready(pred_sampler_train_ready),
      .maint_pred_flush        (maint_pred_flush),
      .pred_maint_flush_done   (pred_maint_flush_done),
      .pred_init_done          (pred_init_done),
      .pred_srrip_force        (pred_srrip_force),
      .regs_pred_force_clear   (regs_pred_force_clear),
      .pred_err_event          (err_events[ErrSrcPredictor])
  );

  // SAMPLER
  sfl_sampler u_sampler (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .pipe_sampler_access_p3  (pipe_sampler_access_p3),
      .sampler_pred_train      (sampler_pred_train),
      .pred_sampler_train_ready(pred_sampler_train_ready),
      .maint_sampler_rotate    (maint_sampler_rotate),
      .sampler_init_done       (sampler_init_done),
      .sampler_regs_drops      (sampler_regs_drops)
  );

  // MAINTENANCE ENGINE
  sfl_maint u_maint (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .cfg_live               (regs_cfg_live),
      .regs_maint_cmd         (regs_maint_cmd),
      .maint_status           (maint_status),
      .maint_ingress_op_valid (maint_ingress_op_valid),
      .maint_ingress_op       (maint_ingress_op),
      .ingress_maint_op_taken (ingress_maint_op_taken),
      .pipe_maint_outcome_p3  (pipe_maint_outcome_p3),
      .wbb_tracker_busy       (wbb_tracker_busy),
      .wbb_tracker_freed      (wbb_tracker_freed),
      .wbb_tracker_error      (wbb_tracker_error),
      .maint_pred_flush       (maint_pred_flush),
      .pred_maint_flush_done  (pred_maint_flush_done),
      .pred_init_done         (pred_init_done),
      .sampler_init_done      (sampler_init_done),
      .maint_sampler_rotate   (maint_sampler_rotate),
      .maint_ingress_init_done(maint_ingress_init_done)
  );

  // STASH AND RESPONSE UNIT
  sfl_stash_rsp u_stash_rsp (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .cfg                     (regs_cfg),
      .pipe_stall              (pipe_stall),
      .pipe_rsp_opcode_p0      (pipe_rsp_opcode_p0),
      .pipe_rsp_partition_p0   (pipe_rsp_partition_p0),
      .rsp_pipe_partition_p1   (rsp_pipe_partition_p1),
      .pipe_rsp_slot_reserve_p0(pipe_rsp_slot_reserve_p0),
      .pipe_rsp_slot_release_p3(pipe_rsp_slot_release_p3),
      .rsp_pipe_slot_available (rsp_pipe_slot_available),
      .rsp_hit_slot_freed      (rsp_hit_slot_freed),
      .data_rsp_push_valid_p6  (data_rsp_push_valid_p6),
      .data_rsp_push_p6        (data_rsp_push_p6),
      .mshr_rsp_fill_push_valid(mshr_rsp_fill_push_valid),
      .mshr_rsp_fill_push      (mshr_rsp_fill_push),
      .rsp_mshr_fill_freed     (rsp_mshr_fill_freed),
      .slice_rsp_valid         (slice_rsp_valid),
      .slice_rsp_opcode        (slice_rsp_opcode),
      .slice_rsp_txn_id        (slice_rsp_txn_id),
      .slice_rsp_data          (slice_rsp_data),
      .slice_rsp_poison        (slice_rsp_poison),
      .slice_rsp_status        (slice_rsp_status),
      .mesh_rsp_credit         (mesh_rsp_credit),
      .rsp_err_event           (err_events[ErrSrcRsp])
  );

  // REGISTERS
  sfl_regs #(
      .AxiIdBits(AxiIdBits)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .regs_cfg             (regs_cfg),
      .regs_cfg_live        (regs_cfg_live),
      .regs_pipe_commit_req (regs_pipe_commit_req),
      .pipe_regs_commit_ack (pipe_regs_commit_ack),
      .regs_maint_cmd       (regs_maint_cmd),
      .maint_status         (maint_status),
      .part_regs_occupancy  (part_regs_occupancy),
      .part_regs_misses     (part_regs_misses),
      .part_regs_selectors  (part_regs_selectors),
      .pred_srrip_force     (pred_srrip_force),
      .regs_pred_force_clear(regs_pred_force_clear),
      .sampler_regs_drops   (sampler_regs_drops),
      .err_regs_status      (err_regs_status),
      .regs_err_ctrl        (regs_err_ctrl)
  );

  // ERROR RECORDS
  sfl_err_rec u_err_rec (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .err_events     (err_events),
      .err_regs_status(err_regs_status),
      .regs_err_ctrl  (regs_err_ctrl),
      .slice_irq      (slice_irq)
  );

endmodule
