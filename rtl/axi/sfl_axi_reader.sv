// AXI4 read side of the master: read IDs, AR issue, R staging and the R queue to the MSHR file.

module sfl_axi_reader
  import sfl_pkg::*;
#(
    parameter  int unsigned AxiIdBits = AxiIdBitsDefault,
    parameter  int unsigned FifoDepth = 4,
    localparam int unsigned CountBits = $clog2(FifoDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // MSHR READS
    input  logic          mshr_axi_read_req_valid,
    input  axi_read_req_t mshr_axi_read_req,
    output logic          axi_mshr_read_req_ready,
    output logic          axi_mshr_read_rsp_valid,
    output axi_read_rsp_t axi_mshr_read_rsp,
    input  logic          mshr_axi_read_rsp_ready,
    output logic          axi_mshr_accept_valid,
    output mshr_index_t   axi_mshr_accept_tag,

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

    // ERRORS
    output err_event_t axi_read_err_event
);

  // Channel field of the error event's detail
  localparam logic ChannelRead = 1'b0;

  typedef logic [AxiIdBits-1:0] axi_id_t;

  typedef struct packed {
    logic       valid;
    axi_id_t    id;
    line_addr_t addr;
  } ar_slot_t;

  typedef struct packed {
    logic       valid;
    logic       stray;
    axi_id_t    id;
    logic [1:0] resp;
  } beat_stage_t;

  typedef struct packed {
    line_data_t data;
    poison_t    user;
  } read_beat_t;

  typedef struct packed {
    mshr_index_t tag;
    line_addr_t  addr;
  } read_entry_t;

  localparam int unsigned ReadEntryBits = $bits(read_entry_t);

  // INTERFACE ENABLE
  // RREADY comes up one cycle after reset so nothing is taken in reset.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else if (!active_q) active_q <= 1'b1;
  end

  // READ IDS
  ar_slot_t ar_q;
  ar_slot_t ar_d;
  logic ar_en;
  logic read_next_any;
  axi_id_t read_next_id;
  logic read_accept;
  logic ar_fire;
  logic r_accept;
  logic r_in_flight;
  read_entry_t read_table_wdata;
  read_entry_t read_table_rdata;

  assign axi_mshr_read_req_ready = read_next_any && (!ar_q.valid || axi_arready);
  assign read_accept = mshr_axi_read_req_valid && axi_mshr_read_req_ready;
  assign ar_fire = axi_arvalid && axi_arready;
  assign r_accept = axi_rvalid && axi_rready;

  assign read_table_wdata.tag = mshr_axi_read_req.tag;
  assign read_table_wdata.addr = mshr_axi_read_req.addr;

  sfl_axi_id_table #(
      .AxiIdBits(AxiIdBits),
      .EntryBits(ReadEntryBits)
  ) u_read_ids (
      .clk                 (clk),
      .rst_n               (rst_n),
      .master_ids_allocate (read_accept),
      .master_ids_entry    (read_table_wdata),
      .ids_master_next_any (read_next_any),
      .ids_master_next_id  (read_next_id),
      .master_ids_issue    (ar_fire),
      .master_ids_issue_id (ar_q.id),
      .master_ids_return   (r_accept),
      .master_ids_return_id(axi_rid),
      .ids_master_in_flight(r_in_flight),
      .ids_master_entry    (read_table_rdata)
  );

  // AR CHANNEL
  always_comb begin
    ar_d = ar_q;
    if (read_accept) begin
      ar_d.valid = 1'b1;
      ar_d.id    = read_next_id;
      ar_d.addr  = mshr_axi_read_req.addr;
    end else if (ar_fire) begin
      ar_d.valid = 1'b0;
    end
  end

  assign ar_en = read_accept || ar_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_q <= '0;
    else if (ar_en) ar_q <= ar_d;
  end

  assign axi_arvalid = ar_q.valid;
  assign axi_arid = ar_q.id;
  assign axi_araddr = {ar_q.addr, LineOffsetBits'(0)};
  assign axi_arlen = AxiLen;
  assign axi_arsize = AxiSize;
  assign axi_arburst = AxiBurstIncr;
  assign axi_arcache = AxiCache;
  assign axi_arprot = AxiProt;

  // R STAGE
  // The beat is registered while the ID table is read. RREADY counts the
  // staged beat against the FIFO so a staged beat always finds room.
  beat_stage_t r_stage_q;
  beat_stage_t r_stage_d;
  read_beat_t r_beat_q;
  logic r_stage_en;
  logic [CountBits-1:0] read_fifo_count;
  logic [CountBits:0] read_fifo_claimed;

  assign r_stage_d.valid = r_accept;
  assign r_stage_d.stray = !r_in_flight;
  assign r_stage_d.id = axi_rid;
  assign r_stage_d.resp = axi_rresp;
  assign r_stage_en = r_accept || r_stage_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_stage_q <= '0;
    else if (r_stage_en) r_stage_q <= r_stage_d;
  end

  always_ff @(posedge clk) begin
    if (r_accept) begin
      r_beat_q.data <= axi_rdata;
      r_beat_q.user <= axi_ruser;
    end
  end

  assign read_fifo_claimed = (CountBits + 1)'(read_fifo_count) + (CountBits + 1)'(r_stage_q.valid);
  assign axi_rready = active_q && (read_fifo_claimed < (CountBits + 1)'(FifoDepth));

  // R FIFO
  // The MSHR tag has its own copy of the queue. The beat queue's head pointer selects over 600
  // bits, and its buffer tree would sit ahead of the tag on the fill engine's claim.
  typedef struct packed {
    line_data_t data;
    poison_t    poison;
    logic       error;
  } read_beat_entry_t;

  localparam int unsigned ReadBeatBits = $bits(read_beat_entry_t);
  localparam int unsigned ReadTagBits = $bits(mshr_index_t);

  read_beat_entry_t read_fifo_push_beat;
  read_beat_entry_t read_fifo_pop_beat;
  mshr_index_t read_fifo_pop_tag;
  logic read_fifo_push;
  logic read_fifo_pop;
  logic read_fifo_full;
  logic read_fifo_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic read_tag_full;  // same as the beat queue's
  logic [CountBits-1:0] read_tag_count;
  // verilator lint_on UNUSEDSIGNAL
  logic read_tag_empty;

  assign read_fifo_push = r_stage_q.valid && !r_stage_q.stray;
  assign read_fifo_push_beat.data = r_beat_q.data;
  assign read_fifo_push_beat.poison = r_beat_q.user;
  assign read_fifo_push_beat.error = r_stage_q.resp != AxiRespOkay;
  assign read_fifo_pop = axi_mshr_read_rsp_valid && mshr_axi_read_rsp_ready;

  sfl_fifo #(
      .DEPTH(FifoDepth),
      .WIDTH(ReadBeatBits)
  ) u_read_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_fifo_push),
      .push_data(read_fifo_push_beat),
      .pop      (read_fifo_pop),
      .pop_data (read_fifo_pop_beat),
      .full     (read_fifo_full),
      .empty    (read_fifo_empty),
      .count    (read_fifo_count)
  );

  sfl_fifo #(
      .DEPTH(FifoDepth),
      .WIDTH(ReadTagBits)
  ) u_read_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_fifo_push),
      .push_data(read_table_rdata.tag),
      .pop      (read_fifo_pop),
      .pop_data (read_fifo_pop_tag),
      .full     (read_tag_full),
      .empty    (read_tag_empty),
      .count    (read_tag_count)
  );

  assign axi_mshr_read_rsp_valid = !read_tag_empty;
  assign axi_mshr_read_rsp.tag = read_fifo_pop_tag;
  assign axi_mshr_read_rsp.data = read_fifo_pop_beat.data;
  assign axi_mshr_read_rsp.poison = read_fifo_pop_beat.poison;
  assign axi_mshr_read_rsp.error = read_fifo_pop_beat.error;

  // MSHR CLOSE ON PUSH
  // The MSHR file stops joins to the entry from the next cycle. The FIFO has no bypass, so the
  // beat reaches the head, and the fill engine, one cycle after its push at the earliest.
  assign axi_mshr_accept_valid = read_fifo_push;
  assign axi_mshr_accept_tag = read_table_rdata.tag;

  // READ ERRORS
  // The event carries the AXI ID in its ID field and the response with the
  // channel (0 R, 1 B) in its detail field.
  always_comb begin
    axi_read_err_event = '0;
    axi_read_err_event.valid = r_stage_q.valid && (r_stage_q.stray || r_stage_q.resp != AxiRespOkay);
    axi_read_err_event.kind = r_stage_q.stray ? ERR_AXI_STRAY : ERR_AXI_READ;
    axi_read_err_event.addr = r_stage_q.stray ? '0 : read_table_rdata.addr;
    axi_read_err_event.id = TxnIdBits'(r_stage_q.id);
    axi_read_err_event.detail = {5'b00000, ChannelRead, r_stage_q.resp};
  end

  // UNUSED
  // RLAST is always high for single-beat bursts and is not checked.
  logic unused_inputs;
  assign unused_inputs = ^{axi_rlast, read_fifo_full, read_fifo_empty};

endmodule
