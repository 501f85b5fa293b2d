// Same-line order, set interlock and entry lifetime of sfl_ingress against a shadow table.
// The checker watches whole port structs and reads only some fields.
// verilator lint_off UNUSEDSIGNAL
module sfl_ingress_order_chk
  import sfl_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          req_accept,
    input req_index_t                    table_accept_index,
    input line_addr_t                    mesh_req_addr,
    input logic         [ReqEntries-1:0] table_valid,
    input logic         [ReqEntries-1:0] table_pick_raw,          // before the stall and hold
    input logic                          pipe_stall,
    input logic                          pipe_ingress_hold,
    input pipe_op_t                      ingress_pipe_op_p0,
    input req_outcome_t                  pipe_ingress_outcome_p3
);

  localparam int unsigned N = ReqEntries;
  localparam int unsigned Stages = 4;  // P0 to P3

  typedef struct packed {
    logic [N-1:0]        live;       // accepted, outcome not yet done
    logic [N-1:0]        in_flight;  // picked, no outcome yet
    logic [N-1:0][N-1:0] older;      // older[i][j]: entry j held the line of entry i when i arrived
  } shadow_t;

  typedef struct packed {
    logic valid;
    set_t set;
  } slot_t;

  shadow_t                   shadow_q;
  shadow_t                   shadow_d;
  logic                      shadow_en;
  line_addr_t                addr_q         [N];
  logic         [     N-1:0] accept_onehot;
  logic         [     N-1:0] done_onehot;
  logic         [     N-1:0] outcome_onehot;
  req_outcome_t              outcome_q;
  logic         [     N-1:0] pick_blocked;
  slot_t        [Stages-1:1] window_q;
  slot_t        [Stages-1:0] window;
  logic                      sets_distinct;
  logic                      p0_addr_ok;
  logic         [     N-1:0] issue_pick;

  assign issue_pick = (pipe_stall || pipe_ingress_hold) ? '0 : table_pick_raw;

  // SHADOW TABLE
  // An outcome takes effect in the table one cycle after P3.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outcome_q <= '0;
    else outcome_q <= pipe_ingress_outcome_p3;
  end

  assign accept_onehot = req_accept ? (N'(1) << table_accept_index) : '0;
  assign outcome_onehot = outcome_q.valid ? (N'(1) << outcome_q.entry) : '0;
  assign done_onehot = outcome_q.outcome.retry ? '0 : outcome_onehot;

  always_comb begin
    shadow_d = shadow_q;
    shadow_d.live = (shadow_q.live & ~done_onehot) | accept_onehot;
    shadow_d.in_flight = (shadow_q.in_flight & ~outcome_onehot) | issue_pick;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (accept_onehot[i]) begin
          shadow_d.older[i][j] = shadow_q.live[j] && !done_onehot[j] && addr_q[j] == mesh_req_addr;
        end else begin
          shadow_d.older[i][j] = shadow_q.older[i][j] && !done_onehot[j];
        end
      end
    end
  end

  assign shadow_en = req_accept || issue_pick != '0 || outcome_onehot != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_q <= '0;
    else if (shadow_en) shadow_q <= shadow_d;
  end

  for (genvar i = 0; i < N; i++) begin : g_addr
    always_ff @(posedge clk) begin
      if (accept_onehot[i]) addr_q[i] <= mesh_req_addr;
    end

    assign pick_blocked[i] = (shadow_q.older[i] & shadow_q.live) != '0;
  end

  assign p0_addr_ok = !ingress_pipe_op_p0.valid || ingress_pipe_op_p0.is_maint ||
      ingress_pipe_op_p0.req.addr == addr_q[ingress_pipe_op_p0.entry];

  // WINDOW FROM P0 TO P3
  always_comb begin
    window[0].valid = ingress_pipe_op_p0.valid;
    if (!ingress_pipe_op_p0.is_maint) window[0].set = line_set(ingress_pipe_op_p0.req.addr);
    else if (ingress_pipe_op_p0.maint.kind == MOP_ADDR)
      window[0].set = line_set(ingress_pipe_op_p0.maint.addr);
    else window[0].set = ingress_pipe_op_p0.maint.set;
    for (int k = 1; k < Stages; k++) window[k] = window_q[k];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_q <= '0;
    else if (!pipe_stall) window_q <= window[Stages-2:0];
  end

  always_comb begin
    sets_distinct = 1'b1;
    for (int a = 0; a < Stages; a++) begin
      for (int b = a + 1; b < Stages; b++) begin
        if (window[a].valid && window[b].valid && window[a].set == window[b].set)
          sets_distinct = 1'b0;
      end
    end
  end

`ifdef SFL_FORMAL
  always_comb if (rst_n) assert ((issue_pick & pick_blocked) == '0);
  always_comb if (rst_n) assert ((issue_pick & ~(shadow_q.live & ~shadow_q.in_flight)) == '0);
  always_comb if (rst_n) assert (!req_accept || !shadow_q.live[table_accept_index]);
  always_comb if (rst_n) assert (table_valid == shadow_q.live);
  always_comb if (rst_n) assert (p0_addr_ok);
  always_comb if (rst_n) assert (sets_distinct);
`else
  assert property (@(posedge clk) disable iff (!rst_n) (issue_pick & pick_blocked) == '0)
  else $error("sfl_ingress: entry picked while an older entry of its line is in the table");

  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_pick & ~(shadow_q.live & ~shadow_q.in_flight)) == '0)
  else $error("sfl_ingress: entry picked twice or after its outcome");

  assert property (@(posedge clk) disable iff (!rst_n)
      req_accept |-> !shadow_q.live[table_accept_index])
  else $error("sfl_ingress: request written over a live entry");

  assert property (@(posedge clk) disable iff (!rst_n) table_valid == shadow_q.live)
  else $error("sfl_ingress: table entries differ from the accepted requests");

  assert property (@(posedge clk) disable iff (!rst_n) p0_addr_ok)
  else $error("sfl_ingress: P0 operation carries another line than its entry");

  assert property (@(posedge clk) disable iff (!rst_n) sets_distinct)
  else $error("sfl_ingress: set interlock broken between pick and P3");
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL

bind sfl_ingress sfl_ingress_order_chk u_sfl_ingress_order_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .req_accept             (req_accept),
    .table_accept_index     (table_accept_index),
    .mesh_req_addr          (mesh_req_addr),
    .table_valid            (table_valid),
    .table_pick_raw         (table_pick),
    .pipe_stall             (pipe_stall),
    .pipe_ingress_hold      (pipe_ingress_hold),
    .ingress_pipe_op_p0     (ingress_pipe_op_p0),
    .pipe_ingress_outcome_p3(pipe_ingress_outcome_p3)
);
