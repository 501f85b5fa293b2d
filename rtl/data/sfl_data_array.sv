// Data array with its P4 to P7 stages and the fill write port.
module sfl_data_array
  import sfl_pkg::*;
  import sfl_data_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TAG PIPELINE
    input  logic      pipe_stall,
    input  data_cmd_t pipe_data_cmd_p3,
    output logic      data_pipe_stall_req,

    // WRITE-DATA BUFFER
    output wdb_ref_t  data_ingress_wdb_read_p4,
    input  wdb_data_t ingress_wdb_rdata,
    output wdb_ref_t  data_ingress_wdb_free_p5,

    // HIT RESPONSES AND WRITE-BACK DATA
    output logic     data_rsp_push_valid_p6,
    output rsp_t     data_rsp_push_p6,
    output wb_data_t data_wbb_data_p6,

    // FILLS
    input  fill_write_t mshr_data_fill,
    output logic        data_mshr_fill_ready,

    // ERRORS
    output err_event_t data_err_event
);

  // STAGES
  data_cmd_t                                  access_read_cmd_p4;
  read_select_t                               access_group_read_p4;
  bank_write_t                                read_access_stage_p6;
  logic                                       read_write_valid_p6;
  line_t                                      read_write_line_p6;
  data_word_t                                 write_way_word_p7;

  // BANK PORTS
  bank_select_t [     Ways-1:0][SubBanks-1:0] access_way_select;
  bank_addr_t                                 access_way_addr_p4;
  bank_addr_t                                 access_way_addr_p7;
  bank_addr_t                                 access_way_addr_held;
  bank_addr_t                                 access_way_addr_fill;
  data_word_t                                 access_way_word_held;
  data_word_t                                 access_way_word_fill;
  data_word_t   [WayGroups-1:0]               group_read_word_p5;

  // P4 AND FILL PORT
  sfl_data_access u_access (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_stall              (pipe_stall),
      .pipe_data_cmd_p3        (pipe_data_cmd_p3),
      .data_pipe_stall_req     (data_pipe_stall_req),
      .data_ingress_wdb_read_p4(data_ingress_wdb_read_p4),
      .mshr_data_fill          (mshr_data_fill),
      .data_mshr_fill_ready    (data_mshr_fill_ready),
      .access_read_cmd_p4      (access_read_cmd_p4),
      .access_group_read_p4    (access_group_read_p4),
      .read_access_stage_p6    (read_access_stage_p6),
      .write_access_word_p7    (write_way_word_p7),
      .access_way_select       (access_way_select),
      .access_way_addr_p4      (access_way_addr_p4),
      .access_way_addr_p7      (access_way_addr_p7),
      .access_way_addr_held    (access_way_addr_held),
      .access_way_addr_fill    (access_way_addr_fill),
      .access_way_word_held    (access_way_word_held),
      .access_way_word_fill    (access_way_word_fill)
  );

  // WAY GROUPS
  // Each instance takes four ways of the bank ports. The instance array takes a generate-block
  // name, so the testbenches reach every bank for backdoor access at
  // g_group[g].g_way[w].g_sub_bank[s].u_bank.
  sfl_data_way_group g_group[WayGroups-1:0] (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pipe_stall            (pipe_stall),
      .access_group_read_p4  (access_group_read_p4),
      .access_group_select   (access_way_select),
      .access_group_addr_p4  (access_way_addr_p4),
      .access_group_addr_p7  (access_way_addr_p7),
      .access_group_addr_held(access_way_addr_held),
      .access_group_addr_fill(access_way_addr_fill),
      .write_group_word_p7   (write_way_word_p7),
      .access_group_word_held(access_way_word_held),
      .access_group_word_fill(access_way_word_fill),
      .group_read_word_p5    (group_read_word_p5)
  );

  // P5
  sfl_data_read u_read (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_stall              (pipe_stall),
      .access_read_cmd_p4      (access_read_cmd_p4),
      .group_read_word_p5      (group_read_word_p5),
      .ingress_wdb_rdata       (ingress_wdb_rdata),
      .data_ingress_wdb_free_p5(data_ingress_wdb_free_p5),
      .data_rsp_push_valid_p6  (data_rsp_push_valid_p6),
      .data_rsp_push_p6        (data_rsp_push_p6),
      .data_wbb_data_p6        (data_wbb_data_p6),
      .data_err_event          (data_err_event),
      .read_access_stage_p6    (read_access_stage_p6),
      .read_write_valid_p6     (read_write_valid_p6),
      .read_write_line_p6      (read_write_line_p6)
  );

  // P6 ENCODE AND P7 WORD
  sfl_data_write u_write (
      .clk                (clk),
      .read_write_valid_p6(read_write_valid_p6),
      .read_write_line_p6 (read_write_line_p6),
      .write_way_word_p7  (write_way_word_p7)
  );

endmodule
