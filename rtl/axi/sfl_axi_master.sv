// AXI4 master for line fetches and write-backs with per-channel ID pools.

module sfl_axi_master
  import sfl_pkg::*;
#(
    parameter int unsigned AxiIdBits = AxiIdBitsDefault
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

    // WRITE-BACK BUFFER WRITES
    input  logic           wbb_axi_write_req_valid,
    input  axi_write_req_t wbb_axi_write_req,
    output logic           axi_wbb_write_req_ready,
    output logic           axi_wbb_write_rsp_valid,
    output axi_write_rsp_t axi_wbb_write_rsp,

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
    output err_event_t axi_read_err_event,
    output err_event_t axi_write_err_event
);

  localparam int unsigned ReadFifoDepth = 4;

  sfl_axi_reader #(
      .AxiIdBits(AxiIdBits),
      .FifoDepth(ReadFifoDepth)
  ) u_reader (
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
      .axi_rlast              (axi_rlast),
      .axi_ruser              (axi_ruser),
      .axi_read_err_event     (axi_read_err_event)
  );

  sfl_axi_writer #(
      .AxiIdBits(AxiIdBits)
  ) u_writer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .wbb_axi_write_req_valid(wbb_axi_write_req_valid),
      .wbb_axi_write_req      (wbb_axi_write_req),
      .axi_wbb_write_req_ready(axi_wbb_write_req_ready),
      .axi_wbb_write_rsp_valid(axi_wbb_write_rsp_valid),
      .axi_wbb_write_rsp      (axi_wbb_write_rsp),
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
      .axi_write_err_event    (axi_write_err_event)
  );

endmodule
