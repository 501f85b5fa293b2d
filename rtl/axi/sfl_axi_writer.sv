// AXI4 write side of the master: write IDs, AW and W from the write-back buffer, and B returns.

module sfl_axi_writer
  import sfl_pkg::*;
#(
    parameter int unsigned AxiIdBits = AxiIdBitsDefault
) (
    input logic clk,
    input logic rst_n,

    // WRITE-BACK BUFFER WRITES
    input  logic           wbb_axi_write_req_valid,
    input  axi_write_req_t wbb_axi_write_req,
    output logic           axi_wbb_write_req_ready,
    output logic           axi_wbb_write_rsp_valid,
    output axi_write_rsp_t axi_wbb_write_rsp,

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

    // ERRORS
    output err_event_t axi_write_err_event
);

  // Channel field of the error event's detail
  localparam logic ChannelWrite = 1'b1;

  typedef logic [AxiIdBits-1:0] axi_id_t;

  typedef struct packed {
    logic    active;
    axi_id_t id;
    logic    aw_done;
    logic    w_done;
  } write_slot_t;

  typedef struct packed {
    logic       valid;
    logic       stray;
    axi_id_t    id;
    logic [1:0] resp;
  } beat_stage_t;

  typedef struct packed {
    tracker_index_t tag;
    line_addr_t     addr;
  } write_entry_t;

  localparam int unsigned WriteEntryBits = $bits(write_entry_t);

  // INTERFACE ENABLE
  // BREADY comes up one cycle after reset so nothing is taken in reset.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else if (!active_q) active_q <= 1'b1;
  end

  // WRITE IDS
  write_slot_t write_slot_q;
  write_slot_t write_slot_d;
  logic write_next_any;
  axi_id_t write_next_id;
  logic write_can_issue;
  logic write_start;
  logic write_done;
  logic aw_fire;
  logic w_fire;
  axi_id_t write_id;
  logic b_accept;
  logic b_in_flight;
  write_entry_t write_table_wdata;
  write_entry_t write_table_rdata;

  assign write_can_issue = wbb_axi_write_req_valid && (write_slot_q.active || write_next_any);
  assign write_start = write_can_issue && !write_slot_q.active;
  assign write_id = write_slot_q.active ? write_slot_q.id : write_next_id;
  assign aw_fire = axi_awvalid && axi_awready;
  assign w_fire = axi_wvalid && axi_wready;
  assign write_done = write_can_issue && (write_slot_q.aw_done || aw_fire) &&
      (write_slot_q.w_done || w_fire);
  assign axi_wbb_write_req_ready = write_done;
  assign b_accept = axi_bvalid && axi_bready;

  assign write_table_wdata.tag = wbb_axi_write_req.tag;
  assign write_table_wdata.addr = wbb_axi_write_req.addr;

  sfl_axi_id_table #(
      .AxiIdBits(AxiIdBits),
      .EntryBits(WriteEntryBits)
  ) u_write_ids (
      .clk                 (clk),
      .rst_n               (rst_n),
      .master_ids_allocate (write_start),
      .master_ids_entry    (write_table_wdata),
      .ids_master_next_any (write_next_any),
      .ids_master_next_id  (write_next_id),
      .master_ids_issue    (write_done),
      .master_ids_issue_id (write_id),
      .master_ids_return   (b_accept),
      .master_ids_return_id(axi_bid),
      .ids_master_in_flight(b_in_flight),
      .ids_master_entry    (write_table_rdata)
  );

  // WRITE SLOT
  // AW and W are driven straight from the write-back buffer's held request.
  // The ID picked in the first cycle is kept until both handshakes are done.
  always_comb begin
    write_slot_d = write_slot_q;
    if (write_done) begin
      write_slot_d = '0;
    end else begin
      write_slot_d.active  = 1'b1;
      write_slot_d.id      = write_id;
      write_slot_d.aw_done = write_slot_q.aw_done || aw_fire;
      write_slot_d.w_done  = write_slot_q.w_done || w_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_slot_q <= '0;
    else if (write_can_issue) write_slot_q <= write_slot_d;
  end

  // AW CHANNEL
  assign axi_awvalid = write_can_issue && !write_slot_q.aw_done;
  assign axi_awid = write_id;
  assign axi_awaddr = {wbb_axi_write_req.addr, LineOffsetBits'(0)};
  assign axi_awlen = AxiLen;
  assign axi_awsize = AxiSize;
  assign axi_awburst = AxiBurstIncr;
  assign axi_awcache = AxiCache;
  assign axi_awprot = AxiProt;

  // W CHANNEL
  assign axi_wvalid = write_can_issue && !write_slot_q.w_done;
  assign axi_wdata = wbb_axi_write_req.data;
  assign axi_wstrb = wbb_axi_write_req.strobe;
  assign axi_wlast = 1'b1;
  assign axi_wuser = wbb_axi_write_req.poison;

  // B STAGE
  beat_stage_t b_stage_q;
  beat_stage_t b_stage_d;
  logic b_stage_en;

  assign axi_bready = active_q;
  assign b_stage_d.valid = b_accept;
  assign b_stage_d.stray = !b_in_flight;
  assign b_stage_d.id = axi_bid;
  assign b_stage_d.resp = axi_bresp;
  assign b_stage_en = b_accept || b_stage_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_stage_q <= '0;
    else if (b_stage_en) b_stage_q <= b_stage_d;
  end

  assign axi_wbb_write_rsp_valid = b_stage_q.valid && !b_stage_q.stray;
  assign axi_wbb_write_rsp.tag   = write_table_rdata.tag;
  assign axi_wbb_write_rsp.error = b_stage_q.resp != AxiRespOkay;

  // WRITE ERRORS
  // The event carries the AXI ID in its ID field and the response with the
  // channel (0 R, 1 B) in its detail field.
  always_comb begin
    axi_write_err_event = '0;
    axi_write_err_event.valid = b_stage_q.valid && (b_stage_q.stray || b_stage_q.resp != AxiRespOkay);
    axi_write_err_event.kind = b_stage_q.stray ? ERR_AXI_STRAY : ERR_AXI_WRITE;
    axi_write_err_event.addr = b_stage_q.stray ? '0 : write_table_rdata.addr;
    axi_write_err_event.id = TxnIdBits'(b_stage_q.id);
    axi_write_err_event.detail = {5'b00000, ChannelWrite, b_stage_q.resp};
  end

endmodule
