// Entry lifetime of sfl_wbb: allocation of free entries only, one send per entry, B frees its entry.
// The checker watches whole port structs and reads only some fields.
// verilator lint_off UNUSEDSIGNAL
module sfl_wbb_life_chk
  import sfl_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input wbb_free_t                           wbb_pipe_free,
    input wb_alloc_t                           pipe_wbb_alloc_p3,
    input wb_data_t                            data_wbb_data_p5,
    input logic                                wbb_axi_write_req_valid,
    input axi_write_req_t                      wbb_axi_write_req,
    input logic                                axi_wbb_write_req_ready,
    input logic                                axi_wbb_write_rsp_valid,
    input axi_write_rsp_t                      axi_wbb_write_rsp,
    input logic           [TrackerEntries-1:0] wbb_tracker_busy,
    input logic           [TrackerEntries-1:0] wbb_tracker_freed,
    input logic           [     WbEntries-1:0] wb_busy,
    input tracker_index_t [     WbEntries-1:0] wb_tracker,
    input wb_index_t                           send_wb_index
);

  typedef logic [WbEntries-1:0] wb_vector_t;
  typedef logic [TrackerEntries-1:0] tracker_vector_t;

  typedef struct packed {
    wb_vector_t      filled;  // data arrived, AW and W not yet done
    tracker_vector_t live;    // reserved, B not yet seen
    tracker_vector_t sent;    // AW and W done, B not yet seen
    tracker_vector_t freed;   // B seen last cycle
  } shadow_t;

  shadow_t                         shadow_q;
  shadow_t                         shadow_d;
  logic                            shadow_en;
  logic                            send_done;
  wb_vector_t                      fill_onehot;
  wb_vector_t                      send_wb_onehot;
  tracker_vector_t                 alloc_onehot;
  tracker_vector_t                 send_onehot;
  tracker_vector_t                 b_onehot;
  logic            [     WbBits:0] wb_zeros;
  logic            [TrackerBits:0] tracker_zeros;
  logic                            send_ok;

  assign send_done = wbb_axi_write_req_valid && axi_wbb_write_req_ready;

  always_comb begin
    fill_onehot = '0;
    send_wb_onehot = '0;
    alloc_onehot = '0;
    send_onehot = '0;
    b_onehot = '0;
    fill_onehot[data_wbb_data_p5.wb_index] = data_wbb_data_p5.valid;
    send_wb_onehot[send_wb_index] = send_done;
    alloc_onehot[pipe_wbb_alloc_p3.tracker] = pipe_wbb_alloc_p3.valid;
    send_onehot[wbb_axi_write_req.tag] = send_done;
    b_onehot[axi_wbb_write_rsp.tag] = axi_wbb_write_rsp_valid;
  end

  // SHADOW ENTRIES
  always_comb begin
    shadow_d.filled = (shadow_q.filled | fill_onehot) & ~send_wb_onehot;
    shadow_d.live   = (shadow_q.live | alloc_onehot) & ~b_onehot;
    shadow_d.sent   = (shadow_q.sent | send_onehot) & ~b_onehot;
    shadow_d.freed  = b_onehot;
  end

  assign shadow_en = data_wbb_data_p5.valid || send_done || pipe_wbb_alloc_p3.valid ||
      axi_wbb_write_rsp_valid || shadow_q.freed != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_q <= '0;
    else if (shadow_en) shadow_q <= shadow_d;
  end

  always_comb begin
    wb_zeros = '0;
    tracker_zeros = '0;
    for (int i = 0; i < WbEntries; i++) if (!wb_busy[i]) wb_zeros += 1'b1;
    for (int j = 0; j < TrackerEntries; j++) if (!wbb_tracker_busy[j]) tracker_zeros += 1'b1;
  end

  // A request leaves only for a filled entry, under its own tracker entry, once.
  assign send_ok = wb_busy[send_wb_index] && shadow_q.filled[send_wb_index] &&
      wb_tracker[send_wb_index] == wbb_axi_write_req.tag && shadow_q.live[wbb_axi_write_req.tag] &&
      !shadow_q.sent[wbb_axi_write_req.tag];

`ifdef SFL_FORMAL
  always_comb
    if (rst_n)
      assert (!pipe_wbb_alloc_p3.valid ||
      (!wb_busy[pipe_wbb_alloc_p3.wb_index] && !wbb_tracker_busy[pipe_wbb_alloc_p3.tracker]));
  always_comb if (rst_n) assert (wbb_pipe_free.wb_free == wb_zeros);
  always_comb if (rst_n) assert (wbb_pipe_free.tracker_free == tracker_zeros);
  always_comb if (rst_n) assert (wbb_tracker_busy == shadow_q.live);
  always_comb if (rst_n) assert (wbb_tracker_freed == shadow_q.freed);
  always_comb if (rst_n) assert (!wbb_axi_write_req_valid || send_ok);
`else
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_wbb_alloc_p3.valid |-> !wb_busy[pipe_wbb_alloc_p3.wb_index] &&
      !wbb_tracker_busy[pipe_wbb_alloc_p3.tracker])
  else $error("sfl_wbb: entry allocated twice while live");

  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_pipe_free.wb_free == wb_zeros && wbb_pipe_free.tracker_free == tracker_zeros)
  else $error("sfl_wbb: free counts differ from the entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_tracker_busy == shadow_q.live && wbb_tracker_freed == shadow_q.freed)
  else $error("sfl_wbb: B did not free exactly its tracker entry");

  assert property (@(posedge clk) disable iff (!rst_n) wbb_axi_write_req_valid |-> send_ok)
  else $error("sfl_wbb: write request without data, under another tracker entry or repeated");
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL

bind sfl_wbb sfl_wbb_life_chk u_sfl_wbb_life_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .wbb_pipe_free          (wbb_pipe_free),
    .pipe_wbb_alloc_p3      (pipe_wbb_alloc_p3),
    .data_wbb_data_p5       (data_wbb_data_p5),
    .wbb_axi_write_req_valid(wbb_axi_write_req_valid),
    .wbb_axi_write_req      (wbb_axi_write_req),
    .axi_wbb_write_req_ready(axi_wbb_write_req_ready),
    .axi_wbb_write_rsp_valid(axi_wbb_write_rsp_valid),
    .axi_wbb_write_rsp      (axi_wbb_write_rsp),
    .wbb_tracker_busy       (wbb_tracker_busy),
    .wbb_tracker_freed      (wbb_tracker_freed),
    .wb_busy                (wb_busy),
    .wb_tracker             (wb_tracker),
    .send_wb_index          (send_q.wb_index)
);
