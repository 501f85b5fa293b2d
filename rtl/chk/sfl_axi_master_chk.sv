// Protocol and ID-pool assertions for sfl_axi_master.

module sfl_axi_master_chk
  import sfl_pkg::*;
#(
    parameter int unsigned AxiIdBits = AxiIdBitsDefault,
    parameter int unsigned ReadFifoDepth = 4,
    localparam int unsigned Ids = 1 << AxiIdBits,
    localparam int unsigned ReadCountBits = $clog2(ReadFifoDepth + 1)
) (
    // Some fields of the port structs are not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    // CLIENTS
    input logic           mshr_axi_read_req_valid,
    input axi_read_req_t  mshr_axi_read_req,
    input logic           axi_mshr_read_req_ready,
    input logic           axi_mshr_read_rsp_valid,
    input axi_read_rsp_t  axi_mshr_read_rsp,
    input logic           mshr_axi_read_rsp_ready,
    input logic           axi_mshr_accept_valid,
    input mshr_index_t    axi_mshr_accept_tag,
    input logic           wbb_axi_write_req_valid,
    input axi_write_req_t wbb_axi_write_req,
    input logic           axi_wbb_write_req_ready,
    input logic           axi_wbb_write_rsp_valid,

    // AXI
    input logic                    axi_arvalid,
    input logic                    axi_arready,
    input logic [   AxiIdBits-1:0] axi_arid,
    input logic [PhysAddrBits-1:0] axi_araddr,
    input logic [             7:0] axi_arlen,
    input logic [             2:0] axi_arsize,
    input logic [             1:0] axi_arburst,
    input logic [             3:0] axi_arcache,
    input logic [             2:0] axi_arprot,
    input logic                    axi_rvalid,
    input logic                    axi_rready,
    input logic [   AxiIdBits-1:0] axi_rid,
    input logic [    LineBits-1:0] axi_rdata,
    input logic [             1:0] axi_rresp,
    input logic [    Granules-1:0] axi_ruser,
    input logic                    axi_awvalid,
    input logic                    axi_awready,
    input logic [   AxiIdBits-1:0] axi_awid,
    input logic [PhysAddrBits-1:0] axi_awaddr,
    input logic [             7:0] axi_awlen,
    input logic [             2:0] axi_awsize,
    input logic [             1:0] axi_awburst,
    input logic [             3:0] axi_awcache,
    input logic [             2:0] axi_awprot,
    input logic                    axi_wvalid,
    input logic                    axi_wready,
    input logic [    LineBits-1:0] axi_wdata,
    input logic [   LineBytes-1:0] axi_wstrb,
    input logic                    axi_wlast,
    input logic [    Granules-1:0] axi_wuser,
    input logic                    axi_bvalid,
    input logic                    axi_bready,
    input logic [   AxiIdBits-1:0] axi_bid,
    input logic [             1:0] axi_bresp,

    // INTERNAL STATE
    input logic [          Ids-1:0] read_busy,
    input logic [          Ids-1:0] read_issued,
    input logic                     read_next_any,
    input logic [    AxiIdBits-1:0] read_next_id,
    input logic [          Ids-1:0] write_busy,
    input logic [          Ids-1:0] write_issued,
    input logic                     write_next_any,
    input logic [    AxiIdBits-1:0] write_next_id,
    input logic                     write_start,
    input logic                     write_slot_active,
    input logic                     write_slot_aw_done,
    input logic                     write_slot_w_done,
    input logic [ReadCountBits-1:0] read_fifo_count,
    input logic                     r_stage_valid,
    input logic                     r_stage_stray,
    input logic                     b_stage_valid,
    input logic                     b_stage_stray,

    // ERRORS
    input err_event_t axi_read_err_event,
    input err_event_t axi_write_err_event
    /* verilator lint_on UNUSEDSIGNAL */
);

  // NOTHING ACCEPTED IN RESET
  assert property (@(posedge clk) !rst_n |-> !axi_rready && !axi_bready)
  else $error("sfl_axi_master: ready while in reset");

  assert property (@(posedge clk) !rst_n |-> !axi_arvalid && !axi_awvalid && !axi_wvalid)
  else $error("sfl_axi_master: valid while in reset");

  // AR HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ))
  else $error("sfl_axi_master: AR dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> axi_arlen == AxiLen && axi_arsize == AxiSize &&
      axi_arburst == AxiBurstIncr && axi_arcache == AxiCache && axi_arprot == AxiProt &&
      axi_araddr[LineOffsetBits-1:0] == '0)
  else $error("sfl_axi_master: AR attribute wrong");

  // AW HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      axi_awid
  ) && $stable(
      axi_awaddr
  ))
  else $error("sfl_axi_master: AW dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> axi_awlen == AxiLen && axi_awsize == AxiSize &&
      axi_awburst == AxiBurstIncr && axi_awcache == AxiCache && axi_awprot == AxiProt &&
      axi_awaddr[LineOffsetBits-1:0] == '0)
  else $error("sfl_axi_master: AW attribute wrong");

  // W HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wuser
  ) && $stable(
      axi_wlast
  ))
  else $error("sfl_axi_master: W dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> axi_wlast)
  else $error("sfl_axi_master: WLAST low");

  // SLAVE SIDE
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rvalid && !axi_rready |=> axi_rvalid && $stable(
      axi_rid
  ) && $stable(
      axi_rdata
  ) && $stable(
      axi_rresp
  ) && $stable(
      axi_ruser
  ))
  else $error("sfl_axi_master: slave dropped or changed R before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      axi_bid
  ) && $stable(
      axi_bresp
  ))
  else $error("sfl_axi_master: slave dropped or changed B before ready");

  // READ IDS
  assert property (@(posedge clk) disable iff (!rst_n) (read_issued & ~read_busy) == '0)
  else $error("sfl_axi_master: read ID issued but not allocated");

  assert property (@(posedge clk) disable iff (!rst_n) read_next_any |-> !read_busy[read_next_id])
  else $error("sfl_axi_master: next read ID is busy");

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_axi_read_req_valid && axi_mshr_read_req_ready |-> read_next_any)
  else $error("sfl_axi_master: read accepted without a free ID");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> read_busy[axi_arid] && !read_issued[axi_arid])
  else $error("sfl_axi_master: AR with an ID already in flight");

  // WRITE IDS
  assert property (@(posedge clk) disable iff (!rst_n) (write_issued & ~write_busy) == '0)
  else $error("sfl_axi_master: write ID issued but not allocated");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_next_any |-> !write_busy[write_next_id])
  else $error("sfl_axi_master: next write ID is busy");

  assert property (@(posedge clk) disable iff (!rst_n) write_start |-> write_next_any)
  else $error("sfl_axi_master: write started without a free ID");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && write_slot_active |-> write_busy[axi_awid] && !write_issued[axi_awid])
  else $error("sfl_axi_master: AW with an ID already in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && !write_slot_active |-> !write_busy[axi_awid])
  else $error("sfl_axi_master: first AW cycle with a busy ID");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wbb_write_req_ready |-> wbb_axi_write_req_valid &&
      (write_slot_aw_done || (axi_awvalid && axi_awready)) &&
      (write_slot_w_done || (axi_wvalid && axi_wready)))
  else $error("sfl_axi_master: write reported done before AW and W");

  // R FIFO ROOM
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(read_fifo_count) + 32'(r_stage_valid) <= ReadFifoDepth)
  else $error("sfl_axi_master: R FIFO and stage over depth");

  // CLIENT HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_axi_read_req_valid && !axi_mshr_read_req_ready |=>
      mshr_axi_read_req_valid && $stable(
      mshr_axi_read_req
  ))
  else $error("sfl_axi_master: read request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_mshr_read_rsp_valid && !mshr_axi_read_rsp_ready |=>
      axi_mshr_read_rsp_valid && $stable(
      axi_mshr_read_rsp
  ))
  else $error("sfl_axi_master: read return dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_axi_write_req_valid && !axi_wbb_write_req_ready |=>
      wbb_axi_write_req_valid && $stable(
      wbb_axi_write_req
  ))
  else $error("sfl_axi_master: write request dropped or changed before ready");

  // PUSH BEFORE HEAD
  // The MSHR file closes an entry to joins on the push, and the fill engine relies on that having
  // happened in an earlier cycle than the one the beat is first at the head.
  logic [Mshrs-1:0] pushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
    end else begin
      if (axi_mshr_accept_valid) pushed_q[axi_mshr_accept_tag] <= 1'b1;
      if (axi_mshr_read_rsp_valid && mshr_axi_read_rsp_ready) begin
        pushed_q[axi_mshr_read_rsp.tag] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_mshr_accept_valid == (r_stage_valid && !r_stage_stray))
  else $error("sfl_axi_master: push report differs from the R FIFO push");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_mshr_accept_valid |-> !pushed_q[axi_mshr_accept_tag])
  else $error("sfl_axi_master: second R beat pushed for one MSHR");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_mshr_read_rsp_valid |-> pushed_q[axi_mshr_read_rsp.tag])
  else $error("sfl_axi_master: R beat at the head in its push cycle or never reported");

  // RETURNS AND ERRORS
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wbb_write_rsp_valid |-> b_stage_valid && !b_stage_stray)
  else $error("sfl_axi_master: write return from a stray B");

  assert property (@(posedge clk) disable iff (!rst_n)
      r_stage_valid && r_stage_stray |-> axi_read_err_event.valid &&
      axi_read_err_event.kind == ERR_AXI_STRAY)
  else $error("sfl_axi_master: stray R not recorded");

  assert property (@(posedge clk) disable iff (!rst_n)
      b_stage_valid && b_stage_stray |-> axi_write_err_event.valid &&
      axi_write_err_event.kind == ERR_AXI_STRAY && !axi_wbb_write_rsp_valid)
  else $error("sfl_axi_master: stray B not recorded or not dropped");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_read_err_event.valid |-> axi_read_err_event.kind inside {ERR_AXI_READ, ERR_AXI_STRAY})
  else $error("sfl_axi_master: wrong read error kind");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_write_err_event.valid |-> axi_write_err_event.kind inside {ERR_AXI_WRITE, ERR_AXI_STRAY})
  else $error("sfl_axi_master: wrong write error kind");

endmodule

bind sfl_axi_master sfl_axi_master_chk #(
    .AxiIdBits    (AxiIdBits),
    .ReadFifoDepth(ReadFifoDepth)
) u_sfl_axi_master_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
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
    .read_busy              (u_reader.u_read_ids.pool_q.busy),
    .read_issued            (u_reader.u_read_ids.pool_q.issued),
    .read_next_any          (u_reader.u_read_ids.pool_q.next.any),
    .read_next_id           (u_reader.u_read_ids.pool_q.next.id),
    .write_busy             (u_writer.u_write_ids.pool_q.busy),
    .write_issued           (u_writer.u_write_ids.pool_q.issued),
    .write_next_any         (u_writer.u_write_ids.pool_q.next.any),
    .write_next_id          (u_writer.u_write_ids.pool_q.next.id),
    .write_start            (u_writer.write_start),
    .write_slot_active      (u_writer.write_slot_q.active),
    .write_slot_aw_done     (u_writer.write_slot_q.aw_done),
    .write_slot_w_done      (u_writer.write_slot_q.w_done),
    .read_fifo_count        (u_reader.read_fifo_count),
    .r_stage_valid          (u_reader.r_stage_q.valid),
    .r_stage_stray          (u_reader.r_stage_q.stray),
    .b_stage_valid          (u_writer.b_stage_q.valid),
    .b_stage_stray          (u_writer.b_stage_q.stray),
    .axi_read_err_event     (axi_read_err_event),
    .axi_write_err_event    (axi_write_err_event)
);
