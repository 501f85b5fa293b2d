// MSHR file: 64 outstanding line fetches with their targets, AXI read requests and the fill engine.
module sfl_mshr
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  mshr_lookup_req_t              pipe_mshr_lookup_p1,
    output mshr_lookup_t                  mshr_pipe_lookup_p1,
    input  mshr_check_t                   pipe_mshr_check_p2,
    output logic                          mshr_pipe_join_ok_p3,
    input  mshr_cmd_t                     pipe_mshr_cmd_p3,
    output mshr_index_t                   mshr_pipe_free_index,
    output logic             [MshrBits:0] mshr_pipe_free_count,
    output logic                          mshr_axi_read_req_valid,
    output axi_read_req_t                 mshr_axi_read_req,
    input  logic                          axi_mshr_read_req_ready,
    input  logic                          axi_mshr_read_rsp_valid,
    input  axi_read_rsp_t                 axi_mshr_read_rsp,
    output logic                          mshr_axi_read_rsp_ready,
    input  logic                          axi_mshr_accept_valid,
    input  mshr_index_t                   axi_mshr_accept_tag,
    output wdb_ref_t                      mshr_ingress_wdb_read,
    input  logic                          ingress_mshr_wdb_grant,
    input  wdb_data_t                     ingress_wdb_rdata,
    output wdb_ref_t                      mshr_ingress_wdb_free,
    output fill_write_t                   mshr_data_fill,
    input  logic                          data_mshr_fill_ready,
    output logic                          mshr_rsp_fill_push_valid,
    output rsp_t                          mshr_rsp_fill_push,
    input  logic                          rsp_mshr_fill_freed,
    output logic             [ Mshrs-1:0] mshr_freed,
    output logic                          mshr_any_free
);

  target_slot_t [Mshrs-1:0] table_target_slots;
  mshr_event_t              axi_table_accept;
  mshr_event_t              axi_table_head;
  fill_head_t               table_fill_head_f1;
  mshr_event_t              fill_table_write_f3;
  mshr_event_t              fill_table_release_f5;
  logic                     fill_target_read_en_f0;
  target_addr_t             fill_target_read_addr_f0;
  logic                     fill_target_load_f1;
  logic                     fill_target_wdb_room_f1;
  mshr_target_t             target_fill_data_f2;

  // STATE TABLE AND CAMS
  assign axi_table_accept.valid = axi_mshr_accept_valid;
  assign axi_table_accept.index = axi_mshr_accept_tag;
  assign axi_table_head.valid   = axi_mshr_read_rsp_valid;
  assign axi_table_head.index   = axi_mshr_read_rsp.tag;

  sfl_mshr_table u_table (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_mshr_lookup_p1  (pipe_mshr_lookup_p1),
      .mshr_pipe_lookup_p1  (mshr_pipe_lookup_p1),
      .pipe_mshr_check_p2   (pipe_mshr_check_p2),
      .mshr_pipe_join_ok_p3 (mshr_pipe_join_ok_p3),
      .pipe_mshr_cmd_p3     (pipe_mshr_cmd_p3),
      .mshr_pipe_free_index (mshr_pipe_free_index),
      .mshr_pipe_free_count (mshr_pipe_free_count),
      .mshr_any_free        (mshr_any_free),
      .axi_table_accept     (axi_table_accept),
      .axi_table_head       (axi_table_head),
      .table_fill_head_f1   (table_fill_head_f1),
      .fill_table_write_f3  (fill_table_write_f3),
      .fill_table_release_f5(fill_table_release_f5),
      .table_target_slots   (table_target_slots)
  );

  // TARGET LISTS
  sfl_mshr_targets u_targets (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_mshr_cmd_p3        (pipe_mshr_cmd_p3),
      .table_target_slots      (table_target_slots),
      .fill_target_read_en_f0  (fill_target_read_en_f0),
      .fill_target_read_addr_f0(fill_target_read_addr_f0),
      .fill_target_load_f1     (fill_target_load_f1),
      .fill_target_wdb_room_f1 (fill_target_wdb_room_f1),
      .target_fill_data_f2     (target_fill_data_f2),
      .mshr_ingress_wdb_read   (mshr_ingress_wdb_read)
  );

  // AXI READ REQUESTS
  sfl_mshr_read_queue u_read_queue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_mshr_cmd_p3       (pipe_mshr_cmd_p3),
      .mshr_axi_read_req_valid(mshr_axi_read_req_valid),
      .mshr_axi_read_req      (mshr_axi_read_req),
      .axi_mshr_read_req_ready(axi_mshr_read_req_ready)
  );

  // FILL ENGINE
  sfl_fill_engine u_fill_engine (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .axi_mshr_read_rsp_valid (axi_mshr_read_rsp_valid),
      .axi_mshr_read_rsp       (axi_mshr_read_rsp),
      .mshr_axi_read_rsp_ready (mshr_axi_read_rsp_ready),
      .table_fill_head_f1      (table_fill_head_f1),
      .fill_table_write_f3     (fill_table_write_f3),
      .fill_table_release_f5   (fill_table_release_f5),
      .fill_target_read_en_f0  (fill_target_read_en_f0),
      .fill_target_read_addr_f0(fill_target_read_addr_f0),
      .fill_target_load_f1     (fill_target_load_f1),
      .fill_target_wdb_room_f1 (fill_target_wdb_room_f1),
      .target_fill_data_f2     (target_fill_data_f2),
      .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .mshr_ingress_wdb_free   (mshr_ingress_wdb_free),
      .mshr_data_fill          (mshr_data_fill),
      .data_mshr_fill_ready    (data_mshr_fill_ready),
      .mshr_rsp_fill_push_valid(mshr_rsp_fill_push_valid),
      .mshr_rsp_fill_push      (mshr_rsp_fill_push),
      .rsp_mshr_fill_freed     (rsp_mshr_fill_freed),
      .mshr_freed              (mshr_freed)
  );

endmodule
