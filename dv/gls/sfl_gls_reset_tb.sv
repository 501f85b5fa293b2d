// Reset of the synthesized slice from an unknown start, in Icarus.
`timescale 1ns / 1ps

module sfl_gls_reset_tb;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned SweepBound = 1280;  // max(2^S, 1,024) + 256 at 256 sets
  localparam int unsigned Credits = 32;
  localparam int unsigned RunCycles = SweepBound + 2 * Credits + 64;
  localparam int unsigned Controls = 11;

  logic clk;
  logic rst_n;
  logic in_reset;

  // CONTROL OUTPUTS
  logic slice_req_credit;
  logic slice_wdata_credit;
  logic slice_rsp_valid;
  logic axi_arvalid;
  logic axi_rready;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;
  logic apb_pready;
  logic apb_pslverr;
  logic slice_irq;

  logic [Controls-1:0] controls;
  string control_names[Controls] = '{
      "slice_irq",
      "apb_pslverr",
      "apb_pready",
      "axi_bready",
      "axi_wvalid",
      "axi_awvalid",
      "axi_rready",
      "axi_arvalid",
      "slice_rsp_valid",
      "slice_wdata_credit",
      "slice_req_credit"
  };

  assign controls = {
    slice_req_credit,
    slice_wdata_credit,
    slice_rsp_valid,
    axi_arvalid,
    axi_rready,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    apb_pready,
    apb_pslverr,
    slice_irq
  };

  // Every data input is held at zero and every valid low, so nothing but the
  // reset and the initialization sweep moves the slice.
  sfl_slice u_slice (
      .clk               (clk),
      .rst_n             (rst_n),
      .mesh_req_valid    (1'b0),
      .mesh_req_opcode   ('0),
      .mesh_req_addr     ('0),
      .mesh_req_txn_id   ('0),
      .mesh_req_partition('0),
      .mesh_req_prefetch (1'b0),
      .mesh_req_signature('0),
      .slice_req_credit  (slice_req_credit),
      .mesh_wdata_valid  (1'b0),
      .mesh_wdata_txn_id ('0),
      .mesh_wdata_data   ('0),
      .mesh_wdata_byte_en('0),
      .mesh_wdata_poison ('0),
      .slice_wdata_credit(slice_wdata_credit),
      .slice_rsp_valid   (slice_rsp_valid),
      .slice_rsp_opcode  (),
      .slice_rsp_txn_id  (),
      .slice_rsp_data    (),
      .slice_rsp_poison  (),
      .slice_rsp_status  (),
      .mesh_rsp_credit   (1'b0),
      .axi_arvalid       (axi_arvalid),
      .axi_arready       (1'b0),
      .axi_arid          (),
      .axi_araddr        (),
      .axi_arlen         (),
      .axi_arsize        (),
      .axi_arburst       (),
      .axi_arcache       (),
      .axi_arprot        (),
      .axi_rvalid        (1'b0),
      .axi_rready        (axi_rready),
      .axi_rid           ('0),
      .axi_rdata         ('0),
      .axi_rresp         ('0),
      .axi_rlast         (1'b0),
      .axi_ruser         ('0),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (1'b0),
      .axi_awid          (),
      .axi_awaddr        (),
      .axi_awlen         (),
      .axi_awsize        (),
      .axi_awburst       (),
      .axi_awcache       (),
      .axi_awprot        (),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (1'b0),
      .axi_wdata         (),
      .axi_wstrb         (),
      .axi_wlast         (),
      .axi_wuser         (),
      .axi_bvalid        (1'b0),
      .axi_bready        (axi_bready),
      .axi_bid           ('0),
      .axi_bresp         ('0),
      .apb_psel          (1'b0),
      .apb_penable       (1'b0),
      .apb_pwrite        (1'b0),
      .apb_paddr         ('0),
      .apb_pwdata        ('0),
      .apb_pstrb         ('0),
      .apb_pprot         ('0),
      .apb_prdata        (),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .slice_irq         (slice_irq)
  );

  // The clock stays low for the first 20 ns, so the first check sees what the
  // asynchronous reset alone makes of an unknown start.
  initial begin
    clk = 1'b0;
    #20;
    forever #5 clk = ~clk;
  end

  // CHECKS
  // Outputs are sampled at the falling edge. In reset every listed output
  // must read low, and after it every one must be 0 or 1 in every cycle.
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned req_credits = 0;
  int unsigned wdata_credits = 0;
  int unsigned first_credit_cycle = 0;

  task automatic report(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic check_controls();
    for (int i = 0; i < Controls; i++) begin
      if (controls[i] !== 1'b0 && controls[i] !== 1'b1) begin
        report($sformatf("%s is %b", control_names[i], controls[i]));
      end else if (in_reset && controls[i] !== 1'b0) begin
        report($sformatf("%s is high in reset", control_names[i]));
      end
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    check_controls();
    if (!in_reset && (slice_req_credit === 1'b1 || slice_wdata_credit === 1'b1)) begin
      if (first_credit_cycle == 0) first_credit_cycle = cycle;
      req_credits += slice_req_credit;
      wdata_credits += slice_wdata_credit;
    end
  end

  // SEQUENCE
  // rst_n is low from time zero, so no flop is ever clocked from a known
  // value before the reset reaches it.
  int unsigned release_cycle;

  initial begin
    rst_n = 1'b0;
    in_reset = 1'b1;
    #15 check_controls();
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    // The logic leaves reset at the second sampling edge
    repeat (2) @(posedge clk);
    #1 in_reset = 1'b0;
    release_cycle = cycle;
    repeat (RunCycles) @(posedge clk);
    @(negedge clk);

    if (req_credits != Credits || wdata_credits != Credits) begin
      report($sformatf("%0d request and %0d write-data credits returned, expected %0d each",
                       req_credits, wdata_credits, Credits));
    end
    $display("gls reset: %0d control outputs checked in %0d cycles, %0d reset cycles",
             Controls, cycle, release_cycle);
    $display("gls reset: %0d request and %0d write-data credits, the first %0d cycles after reset",
             req_credits, wdata_credits, first_credit_cycle - release_cycle);
    if (errors == 0) $display("PASS gls_reset");
    else $display("FAIL gls_reset (%0d errors)", errors);
    $finish;
  end

endmodule
