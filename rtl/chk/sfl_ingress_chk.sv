// Credit, issue, set-interlock and write-data buffer assertions for sfl_ingress.
module sfl_ingress_chk
  import sfl_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          maint_ingress_init_done,
    input logic                          slice_req_credit,
    input logic                          slice_wdata_credit,
    input logic                          mesh_req_valid,
    input logic                          mesh_wdata_valid,
    input logic                          req_accept,
    input logic                          req_spend_valid,
    input logic                          wdata_spend_valid,
    input logic                          table_space,
    input logic                          flit_pair,
    input logic                          wdb_space,
    input logic                          pending_full,
    input logic                          pending_push,
    input logic         [ReqEntries-1:0] table_valid,
    input logic         [ReqEntries-1:0] table_ready,
    input logic         [ReqEntries-1:0] table_pick_raw,            // before the stall and hold
    input logic         [ReqEntries-1:0] table_picked,
    input req_index_t                    table_accept_index,
    input logic         [ReqEntries-1:0] table_age_live,            // the pick's age order
    input logic         [ReqEntries-1:0] lock_block,
    input logic         [ReqEntries-1:0] lock_block_stages,
    input logic         [ReqEntries-1:0] store_read,
    input logic                          maint_ingress_op_valid,
    input maint_op_t                     maint_ingress_op,
    input logic                          ingress_maint_op_taken,
    input logic                          pipe_stall,
    input logic                          pipe_ingress_hold,
    input pipe_op_t                      ingress_pipe_op_p0,
    // only the valid bit and entry of the outcome are checked here
    // verilator lint_off UNUSEDSIGNAL
    input req_outcome_t                  pipe_ingress_outcome_p3,
    // verilator lint_on UNUSEDSIGNAL
    input wdb_ref_t                      data_ingress_wdb_read_p4,
    input wdb_ref_t                      data_ingress_wdb_free_p5,
    input wdb_ref_t                      mshr_ingress_wdb_read,
    input wdb_ref_t                      mshr_ingress_wdb_free,
    input logic                          ingress_mshr_wdb_grant,
    input logic                          ingress_pipe_stall_req,
    input logic         [WdbEntries-1:0] wdb_busy,
    // only the valid bit and kind of the error event are checked here
    // verilator lint_off UNUSEDSIGNAL
    input err_event_t                    ingress_err_event
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned N = ReqEntries;
  localparam int unsigned Stages = 4;  // P0 to P3
  localparam int unsigned CountBits = 7;

  typedef struct packed {
    logic       valid;
    logic       is_maint;
    req_index_t entry;
    set_t       set;
  } slot_t;

  slot_t [   Stages-1:1] shadow_q;
  slot_t [   Stages-1:0] window;
  logic  [        N-1:0] in_flight_q;
  logic  [CountBits-1:0] req_held_q;
  logic  [CountBits-1:0] wdata_held_q;
  logic  [CountBits-1:0] fill_wait_q;
  logic                  sets_distinct;
  logic  [        N-1:0] issue_pick;
  logic  [        N-1:0] issue_pick_q;
  logic  [        N-1:0] accept_last_q;

  // PICK AS THE GRANT TAKES IT
  assign issue_pick = (pipe_stall || pipe_ingress_hold) ? '0 : table_pick_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_pick_q <= '0;
    else issue_pick_q <= issue_pick;
  end

  // ACCEPTANCE OF THE PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept_last_q <= '0;
    else accept_last_q <= req_accept ? ({{(N - 1) {1'b0}}, 1'b1} << table_accept_index) : '0;
  end

  // MODEL OF THE WINDOW FROM P0 TO P3
  always_comb begin
    window[0].valid = ingress_pipe_op_p0.valid;
    window[0].is_maint = ingress_pipe_op_p0.is_maint;
    window[0].entry = ingress_pipe_op_p0.entry;
    window[0].set = ingress_pipe_op_p0.is_maint ?
        ((ingress_pipe_op_p0.maint.kind == MOP_ADDR) ? line_set(ingress_pipe_op_p0.maint.addr) :
        ingress_pipe_op_p0.maint.set) : line_set(ingress_pipe_op_p0.req.addr);
    for (int k = 1; k < Stages; k++) window[k] = shadow_q[k];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_q <= '0;
    else if (!pipe_stall) shadow_q <= window[Stages-2:0];
  end

  always_comb begin
    sets_distinct = 1'b1;
    for (int a = 0; a < Stages; a++) begin
      for (int b = a + 1; b < Stages; b++) begin
        if (window[a].valid && window[b].valid && window[a].set == window[b].set) begin
          sets_distinct = 1'b0;
        end
      end
    end
  end

  // ENTRIES IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (issue_pick[i]) in_flight_q[i] <= 1'b1;
        else if (pipe_ingress_outcome_p3.valid && pipe_ingress_outcome_p3.entry == req_index_t'(i))
          in_flight_q[i] <= 1'b0;
      end
    end
  end

  // CREDITS HELD BY THE MESH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held_q   <= '0;
      wdata_held_q <= '0;
    end else begin
      req_held_q <= req_held_q + CountBits'(slice_req_credit)
          - CountBits'(mesh_req_valid && req_held_q != '0);
      wdata_held_q <= wdata_held_q + CountBits'(slice_wdata_credit)
          - CountBits'(mesh_wdata_valid && wdata_held_q != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_wait_q <= '0;
    else if (mshr_ingress_wdb_read.valid && !ingress_mshr_wdb_grant)
      fill_wait_q <= fill_wait_q + 1'b1;
    else fill_wait_q <= '0;
  end

  // CREDITS
  assert property (@(posedge clk) disable iff (!rst_n)
      !maint_ingress_init_done |-> !slice_req_credit && !slice_wdata_credit)
  else $error("sfl_ingress: credit returned before initialization ended");

  assert property (@(posedge clk) disable iff (!rst_n) req_spend_valid == (req_held_q != '0))
  else $error("sfl_ingress: request credit count disagrees with the pulses");

  assert property (@(posedge clk) disable iff (!rst_n) wdata_spend_valid == (wdata_held_q != '0))
  else $error("sfl_ingress: write-data credit count disagrees with the pulses");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      table_valid
  ) + int'(req_held_q) <= N)
  else $error("sfl_ingress: more request credits out than free table entries");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      wdb_busy
  ) + int'(wdata_held_q) <= WdbEntries)
  else $error("sfl_ingress: more write-data credits out than free buffer entries");

  assert property (@(posedge clk) disable iff (!rst_n) req_spend_valid |-> table_space)
  else $error("sfl_ingress: credited request without a free table entry");

  assert property (@(posedge clk) disable iff (!rst_n) flit_pair |-> wdb_space)
  else $error("sfl_ingress: flit stored without a free buffer entry");

  assert property (@(posedge clk) disable iff (!rst_n) !(pending_push && pending_full))
  else $error("sfl_ingress: write queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      req_accept |-> mesh_req_valid && maint_ingress_init_done)
  else $error("sfl_ingress: request accepted before initialization ended");

  // ISSUE
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_pick))
  else $error("sfl_ingress: more than one entry picked");

  assert property (@(posedge clk) disable iff (!rst_n) (issue_pick & ~table_ready) == '0)
  else $error("sfl_ingress: entry picked while not ready");

  assert property (@(posedge clk) disable iff (!rst_n) (issue_pick & in_flight_q) == '0)
  else $error("sfl_ingress: entry picked while in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_maint_op_taken |-> maint_ingress_op_valid && issue_pick == '0)
  else $error("sfl_ingress: maintenance taken with no operation or beside a request");

  assert property (@(posedge clk) disable iff (!rst_n)
      (pipe_stall || pipe_ingress_hold) |-> issue_pick == '0 && !ingress_maint_op_taken)
  else $error("sfl_ingress: pick while stalled or held");

  assert property (@(posedge clk) disable iff (!rst_n)
      !maint_ingress_init_done |-> issue_pick == '0)
  else $error("sfl_ingress: request picked before initialization ended");

  assert property (@(posedge clk) disable iff (!rst_n) pipe_stall |=> $stable(ingress_pipe_op_p0))
  else $error("sfl_ingress: P0 operation changed under a stall");

  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_ingress_hold && !pipe_stall |=> !ingress_pipe_op_p0.valid)
  else $error("sfl_ingress: operation issued under a hold");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_pipe_op_p0.valid && !ingress_pipe_op_p0.is_maint
      |-> table_valid[ingress_pipe_op_p0.entry] && in_flight_q[ingress_pipe_op_p0.entry])
  else $error("sfl_ingress: P0 operation names an idle entry");

  assert property (@(posedge clk) disable iff (!rst_n) sets_distinct)
  else $error("sfl_ingress: two operations of one set between pick and P3");

  // The age order takes a new entry a cycle after its acceptance, before it can be ready
  assert property (@(posedge clk) disable iff (!rst_n)
      table_age_live == (table_valid & ~accept_last_q))
  else $error("sfl_ingress: age order differs from the entries accepted before the last cycle");

  assert property (@(posedge clk) disable iff (!rst_n) (table_ready & accept_last_q) == '0)
  else $error("sfl_ingress: entry ready in the cycle after its acceptance");

  // COPIES OF THE PICK AND THE BLOCK
  assert property (@(posedge clk) disable iff (!rst_n) table_picked == issue_pick_q)
  else $error("sfl_ingress: the table's pick register differs from the grant");

  assert property (@(posedge clk) disable iff (!rst_n) lock_block == lock_block_stages)
  else $error("sfl_ingress: registered lock block differs from the operations in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      store_read == ((ingress_pipe_op_p0.valid && !ingress_pipe_op_p0.is_maint) ?
      ({{(N-1){1'b0}}, 1'b1} << ingress_pipe_op_p0.entry) : '0))
  else $error("sfl_ingress: the store's copy of the grant differs from the grant");

  // MAINTENANCE HANDSHAKE (assumed of the engine)
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_ingress_op_valid && !ingress_maint_op_taken
      |=> maint_ingress_op_valid && $stable(
      maint_ingress_op
  ))
  else $error("sfl_ingress: maintenance operation withdrawn or changed before it was taken");

  // OUTCOMES (assumed of the pipe)
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_ingress_outcome_p3.valid |-> !pipe_stall && window[Stages-1].valid
      && !window[Stages-1].is_maint && window[Stages-1].entry == pipe_ingress_outcome_p3.entry)
  else $error("sfl_ingress: outcome without a request in P3");

  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_ingress_outcome_p3.valid |-> in_flight_q[pipe_ingress_outcome_p3.entry])
  else $error("sfl_ingress: outcome for an entry not in flight");

  // WRITE-DATA BUFFER
  assert property (@(posedge clk) disable iff (!rst_n)
      data_ingress_wdb_read_p4.valid |-> wdb_busy[data_ingress_wdb_read_p4.index])
  else $error("sfl_ingress: data-path read of a free entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_mshr_wdb_grant |-> mshr_ingress_wdb_read.valid
      && (!data_ingress_wdb_read_p4.valid || ingress_pipe_stall_req)
      && wdb_busy[mshr_ingress_wdb_read.index])
  else $error("sfl_ingress: fill engine granted a busy port or a free entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      data_ingress_wdb_read_p4.valid && !pipe_stall |-> !ingress_mshr_wdb_grant)
  else $error("sfl_ingress: fill engine took the port from an advancing P4 read");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_pipe_stall_req |=> !ingress_pipe_stall_req)
  else $error("sfl_ingress: stall request longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_pipe_stall_req && mshr_ingress_wdb_read.valid |-> ingress_mshr_wdb_grant)
  else $error("sfl_ingress: stall cycle without a fill-engine grant");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(fill_wait_q) <= StarveCycles)
  else $error("sfl_ingress: fill engine waited beyond the bound");

  assert property (@(posedge clk) disable iff (!rst_n)
      data_ingress_wdb_free_p5.valid |-> wdb_busy[data_ingress_wdb_free_p5.index])
  else $error("sfl_ingress: data path freed a free buffer entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_ingress_wdb_free.valid |-> wdb_busy[mshr_ingress_wdb_free.index])
  else $error("sfl_ingress: fill engine freed a free buffer entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      data_ingress_wdb_free_p5.valid && mshr_ingress_wdb_free.valid
      |-> data_ingress_wdb_free_p5.index != mshr_ingress_wdb_free.index)
  else $error("sfl_ingress: one buffer entry freed twice in a cycle");

  // ERRORS
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_err_event.valid |-> ingress_err_event.kind inside {ERR_MESH_WDATA, ERR_MESH_ID})
  else $error("sfl_ingress: error event of a foreign kind");

  assert property (@(posedge clk) disable iff (!rst_n)
      mesh_wdata_valid && !flit_pair |=> ingress_err_event.valid)
  else $error("sfl_ingress: dropped flit not recorded");

  // KNOWN OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        slice_req_credit,
        slice_wdata_credit,
        ingress_pipe_op_p0.valid,
        ingress_maint_op_taken,
        ingress_mshr_wdb_grant,
        ingress_pipe_stall_req,
        ingress_err_event.valid
      }
  ))
  else $error("sfl_ingress: unknown control output");

endmodule

bind sfl_ingress sfl_ingress_chk u_sfl_ingress_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .maint_ingress_init_done (maint_ingress_init_done),
    .slice_req_credit        (slice_req_credit),
    .slice_wdata_credit      (slice_wdata_credit),
    .mesh_req_valid          (mesh_req_valid),
    .mesh_wdata_valid        (mesh_wdata_valid),
    .req_accept              (req_accept),
    .req_spend_valid         (u_mesh.req_spend_valid),
    .wdata_spend_valid       (u_mesh.wdata_spend_valid),
    .table_space             (table_space),
    .flit_pair               (flit_pair),
    .wdb_space               (wdb_space),
    .pending_full            (u_mesh.pending_full),
    .pending_push            (u_mesh.pending_push),
    .table_valid             (table_valid),
    .table_ready             (table_ready & ~lock_block),
    .table_pick_raw          (table_pick),
    .table_picked            (table_picked),
    .table_accept_index      (table_accept_index),
    .table_age_live          (u_table.u_pick.ready_live),
    .lock_block              (lock_block),
    .lock_block_stages       (u_lock.stage_block),
    .store_read              (u_store.read_q),
    .maint_ingress_op_valid  (maint_ingress_op_valid),
    .maint_ingress_op        (maint_ingress_op),
    .ingress_maint_op_taken  (ingress_maint_op_taken),
    .pipe_stall              (pipe_stall),
    .pipe_ingress_hold       (pipe_ingress_hold),
    .ingress_pipe_op_p0      (ingress_pipe_op_p0),
    .pipe_ingress_outcome_p3 (pipe_ingress_outcome_p3),
    .data_ingress_wdb_read_p4(data_ingress_wdb_read_p4),
    .data_ingress_wdb_free_p5(data_ingress_wdb_free_p5),
    .mshr_ingress_wdb_read   (mshr_ingress_wdb_read),
    .mshr_ingress_wdb_free   (mshr_ingress_wdb_free),
    .ingress_mshr_wdb_grant  (ingress_mshr_wdb_grant),
    .ingress_pipe_stall_req  (ingress_pipe_stall_req),
    .wdb_busy                (wdb_busy),
    .ingress_err_event       (ingress_err_event)
);
