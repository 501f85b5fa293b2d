// Write-data buffer: flit storage, entry allocation and the shared read port.
module sfl_wdb
  import sfl_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // FLIT STORE
    input  logic                        ingress_wdb_store,
    input  wdb_data_t                   ingress_wdb_store_data,
    output logic                        wdb_ingress_space,         // a free entry exists
    output wdb_index_t                  wdb_ingress_store_index,
    // READ PORT
    input  wdb_ref_t                    data_ingress_wdb_read_p4,
    input  wdb_ref_t                    mshr_ingress_wdb_read,
    output logic                        ingress_mshr_wdb_grant,
    output wdb_data_t                   ingress_wdb_rdata,
    output logic                        ingress_pipe_stall_req,
    // FREES
    input  wdb_ref_t                    data_ingress_wdb_free_p5,
    input  wdb_ref_t                    mshr_ingress_wdb_free,
    output logic       [           1:0] wdb_credit_free_count,
    output logic       [WdbEntries-1:0] wdb_busy
);

  localparam int unsigned WaitBits = $clog2(StarveCycles + 1);
  localparam int unsigned DataBits = $bits(wdb_data_t);

  typedef struct packed {
    logic                  active;     // out of reset, the read port may grant
    logic [WdbEntries-1:0] busy;
    logic [WaitBits-1:0]   fill_wait;  // cycles the fill engine has waited
    logic                  stall_req;
  } state_t;

  state_t state_q;
  state_t state_d;
  logic state_en;
  logic [WdbEntries-1:0] store_onehot;
  logic [WdbEntries-1:0] free_onehot;
  logic read_en;
  wdb_index_t read_index;

  // LOWEST FREE ENTRY
  always_comb begin
    wdb_ingress_store_index = '0;
    for (int i = WdbEntries - 1; i >= 0; i--) begin
      if (!state_q.busy[i]) wdb_ingress_store_index = wdb_index_t'(i);
    end
  end

  assign wdb_ingress_space = !(&state_q.busy);

  // READ PORT
  // The data path owns the port whenever P4 holds a read, stalled or not, so the grant does not
  // wait for pipe_stall. In the cycle of this unit's own stall request P4 is held, so the fill
  // engine is served and the data path's read that cycle is dropped.
  logic data_read_owns;

  assign data_read_owns = data_ingress_wdb_read_p4.valid && !state_q.stall_req;
  assign ingress_mshr_wdb_grant = state_q.active && mshr_ingress_wdb_read.valid && !data_read_owns;
  assign read_en = data_read_owns || ingress_mshr_wdb_grant;
  assign read_index = data_read_owns ? data_ingress_wdb_read_p4.index : mshr_ingress_wdb_read.index;

  // ENTRY TRACKING
  assign store_onehot = ingress_wdb_store ? ({{(WdbEntries-1){1'b0}}, 1'b1} << wdb_ingress_store_index) : '0;
  assign free_onehot = (data_ingress_wdb_free_p5.valid ?
      ({{(WdbEntries-1){1'b0}}, 1'b1} << data_ingress_wdb_free_p5.index) : '0)
      | (mshr_ingress_wdb_free.valid ? ({{(WdbEntries-1){1'b0}}, 1'b1} << mshr_ingress_wdb_free.index) : '0);

  assign wdb_credit_free_count = 2'(data_ingress_wdb_free_p5.valid)
      + 2'(mshr_ingress_wdb_free.valid);

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    state_d.active = 1'b1;
    state_d.busy = (state_q.busy | store_onehot) & ~free_onehot;

    if (!mshr_ingress_wdb_read.valid || ingress_mshr_wdb_grant) begin
      state_d.fill_wait = '0;
    end else if (state_q.fill_wait != WaitBits'(StarveCycles)) begin
      state_d.fill_wait = state_q.fill_wait + 1'b1;
    end

    state_d.stall_req = mshr_ingress_wdb_read.valid && !ingress_mshr_wdb_grant
        && !state_q.stall_req && (state_q.fill_wait >= WaitBits'(StarveCycles - 1));
  end

  assign state_en = !state_q.active || ingress_wdb_store || (free_onehot != '0)
      || mshr_ingress_wdb_read.valid || (state_q.fill_wait != '0) || state_q.stall_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= '0;
    else if (state_en) state_q <= state_d;
  end

  assign ingress_pipe_stall_req = state_q.stall_req;
  assign wdb_busy = state_q.busy;

  // STORAGE
  sfl_ram_1r1w #(
      .DEPTH(WdbEntries),
      .WIDTH(DataBits)
  ) u_ram (
      .clk    (clk),
      .rd_en  (read_en),
      .rd_addr(read_index),
      .rd_data(ingress_wdb_rdata),
      .wr_en  (ingress_wdb_store),
      .wr_addr(wdb_ingress_store_index),
      .wr_mask({DataBits{1'b1}}),
      .wr_data(ingress_wdb_store_data)
  );

endmodule
