// Formal harness of sfl_wbb: reservations at the offered entries, data once per entry, B once per send.
module sfl_wbb_fv
  import sfl_pkg::*;
(
    input logic           clk,
    input logic           pipe_stall,
    input lookup_t        pipe_wbb_lookup_p0,
    input logic           alloc_valid,
    input line_addr_t     alloc_addr,
    input logic           data_valid,
    input wb_index_t      data_wb_index,
    input logic           axi_wbb_write_req_ready,
    input logic           axi_wbb_write_rsp_valid,
    input axi_write_rsp_t axi_wbb_write_rsp
);

  typedef struct packed {
    logic [WbEntries-1:0]      waiting;  // reserved, data not yet sent by P5
    logic [TrackerEntries-1:0] sent;     // AW and W done, B not yet returned
  } env_t;

  logic                                 rst_n;
  logic                                 start_q = 1'b1;
  tracker_lookup_t                      wbb_pipe_lookup_p1;
  wbb_free_t                            wbb_pipe_free;
  wb_alloc_t                            pipe_wbb_alloc_p3;
  wb_data_t                             data_writeback_p5;
  logic                                 data_wbb_valid_p6_q;
  wb_data_t                             data_wbb_payload_p6_q;
  wb_data_t                             data_wbb_data_p6;
  logic                                 wbb_axi_write_req_valid;
  axi_write_req_t                       wbb_axi_write_req;
  logic            [TrackerEntries-1:0] wbb_tracker_busy;
  logic            [TrackerEntries-1:0] wbb_tracker_freed;
  logic            [TrackerEntries-1:0] wbb_tracker_error;
  logic                                 wbb_any_free;
  env_t                                 env_q;
  env_t                                 env_d;

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // TAG PIPELINE AND DATA PATH
  always_comb begin
    pipe_wbb_alloc_p3 = '0;
    pipe_wbb_alloc_p3.valid = alloc_valid;
    pipe_wbb_alloc_p3.wb_index = wbb_pipe_free.wb_index;
    pipe_wbb_alloc_p3.tracker = wbb_pipe_free.tracker_index;
    pipe_wbb_alloc_p3.addr = alloc_addr;
    data_writeback_p5 = '0;
    data_writeback_p5.valid = data_valid;
    data_writeback_p5.wb_index = data_wb_index;
  end

  // DATA ARRAY P6 REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_wbb_valid_p6_q <= 1'b0;
    else if (data_valid || data_wbb_valid_p6_q) data_wbb_valid_p6_q <= data_valid;
  end

  always_ff @(posedge clk) begin
    if (data_valid) data_wbb_payload_p6_q <= data_writeback_p5;
  end

  always_comb begin
    data_wbb_data_p6 = data_wbb_payload_p6_q;
    data_wbb_data_p6.valid = data_wbb_valid_p6_q;
  end

  sfl_wbb u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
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

  // ENVIRONMENT
  always_comb begin
    env_d = env_q;
    if (data_valid) env_d.waiting[data_wb_index] = 1'b0;
    if (alloc_valid) env_d.waiting[wbb_pipe_free.wb_index] = 1'b1;
    if (axi_wbb_write_rsp_valid) env_d.sent[axi_wbb_write_rsp.tag] = 1'b0;
    if (wbb_axi_write_req_valid && axi_wbb_write_req_ready)
      env_d.sent[wbb_axi_write_req.tag] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) env_q <= '0;
    else env_q <= env_d;
  end

`ifdef SFL_FORMAL_COUNT
  always_comb
    assume (!alloc_valid || (wbb_pipe_free.wb_free != '0 && wbb_pipe_free.tracker_free != '0));
`else
  always_comb assume (!alloc_valid || (u_dut.wb_busy != '1 && wbb_tracker_busy != '1));
`endif
  always_comb assume (!data_valid || env_q.waiting[data_wb_index]);
  always_comb assume (!axi_wbb_write_rsp_valid || env_q.sent[axi_wbb_write_rsp.tag]);

  // HELPER INVARIANTS
  // The environment records agree with the checker's shadow, so the induction step sees data and
  // B responses only for entries that can take them. An entry whose data sits in the data
  // array's P6 register is neither waiting nor filled.
  logic [WbEntries-1:0] staged;
  logic [WbEntries-1:0] unfilled;
  logic                 waiting_ok;
  logic                 sent_ok;
  logic                 waiting_ok_q;

  always_comb begin
    staged = '0;
    staged[data_wbb_data_p6.wb_index] = data_wbb_data_p6.valid;
  end

  assign unfilled = u_dut.wb_busy & ~u_dut.u_sfl_wbb_life_chk.shadow_q.filled;
  assign waiting_ok = env_q.waiting == (unfilled & ~staged) && (staged & ~unfilled) == '0;
  assign sent_ok = env_q.sent == u_dut.u_sfl_wbb_life_chk.shadow_q.sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting_ok_q <= 1'b1;
    else waiting_ok_q <= waiting_ok;
  end

`ifdef SFL_FORMAL_ENTRIES
  always_comb if (rst_n) assert (waiting_ok);
`elsif SFL_FORMAL_TRACKER
  always_comb if (rst_n) assume (waiting_ok);
  always_comb if (rst_n) assert (sent_ok);
`elsif SFL_FORMAL_COUNT
  always_comb if (rst_n) assume (waiting_ok && sent_ok);
`else
  always_comb if (rst_n) assume (waiting_ok_q);
`endif

endmodule
