// Directed mesh traffic through the slice from an unknown start, in Icarus.
`timescale 1ns / 1ps

module sfl_gls_traffic_tb;

  localparam int unsigned SetBits = `SFL_SET_BITS;
  localparam int unsigned Ways = 16;
  localparam int unsigned Credits = 32;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned WatchdogCycles = 16000;
  localparam int unsigned Controls = 11;
  localparam int unsigned AxiIds = 64;

  // LINES UNDER TEST
  // Four sets each take more written lines than they have ways, so at least
  // SpillPerSet dirty victims per set go back to memory before the clean.
  localparam int unsigned FullSets = 4;
  localparam int unsigned LinesPerSet = Ways + 4;
  localparam int unsigned SpillPerSet = LinesPerSet - Ways;
  localparam int unsigned SparseLines = 8;
  localparam int unsigned Lines = FullSets * LinesPerSet + SparseLines;
  localparam int unsigned MaxOps = 256;
  localparam logic [41:0] TagBase = 42'h2a5_0000_0000;

  localparam logic [2:0] OpRead = 3'd0;
  localparam logic [2:0] OpWrite = 3'd1;
  localparam logic [2:0] OpPartial = 3'd2;

  // APB REGISTERS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegParams = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegMaintCmd = 12'h030;
  localparam logic [11:0] RegMaintStatus = 12'h040;
  localparam logic [11:0] RegErrStatus = 12'h050;
  localparam logic [31:0] IdValue = 32'h5f1c_0100;
  localparam logic [31:0] ParamsValue = 32'h0640_1000 | SetBits;
  localparam logic [3:0] CleanAll = 4'h7;

  // AXI ATTRIBUTES
  // LEN, SIZE, BURST, CACHE and PROT of every AR and AW
  localparam logic [19:0] Attributes = {8'd0, 3'd6, 2'd1, 4'b0011, 3'd0};

  logic clk;
  logic rst_n;
  logic in_reset = 1'b1;
  logic checking = 1'b0;

  // MESH PORT
  logic mesh_req_valid;
  logic [2:0] mesh_req_opcode;
  logic [41:0] mesh_req_addr;
  logic [11:0] mesh_req_txn_id;
  logic [3:0] mesh_req_partition;
  logic [11:0] mesh_req_signature;
  logic slice_req_credit;
  logic mesh_wdata_valid;
  logic [11:0] mesh_wdata_txn_id;
  logic [511:0] mesh_wdata_data;
  logic [63:0] mesh_wdata_byte_en;
  logic slice_wdata_credit;
  logic slice_rsp_valid;
  logic slice_rsp_opcode;
  logic [11:0] slice_rsp_txn_id;
  logic [511:0] slice_rsp_data;
  logic [7:0] slice_rsp_poison;
  logic slice_rsp_status;
  logic mesh_rsp_credit;

  // AXI4 PORT
  logic axi_arvalid;
  logic axi_arready;
  logic [5:0] axi_arid;
  logic [47:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_rvalid;
  logic axi_rready;
  logic [5:0] axi_rid;
  logic [511:0] axi_rdata;
  logic axi_awvalid;
  logic axi_awready;
  logic [5:0] axi_awid;
  logic [47:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_wvalid;
  logic axi_wready;
  logic [511:0] axi_wdata;
  logic [63:0] axi_wstrb;
  logic axi_wlast;
  logic [7:0] axi_wuser;
  logic axi_bvalid;
  logic axi_bready;
  logic [5:0] axi_bid;

  // APB4 PORT
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic slice_irq;

  sfl_slice u_slice (
      .clk               (clk),
      .rst_n             (rst_n),
      .mesh_req_valid    (mesh_req_valid),
      .mesh_req_opcode   (mesh_req_opcode),
      .mesh_req_addr     (mesh_req_addr),
      .mesh_req_txn_id   (mesh_req_txn_id),
      .mesh_req_partition(mesh_req_partition),
      .mesh_req_prefetch (1'b0),
      .mesh_req_signature(mesh_req_signature),
      .slice_req_credit  (slice_req_credit),
      .mesh_wdata_valid  (mesh_wdata_valid),
      .mesh_wdata_txn_id (mesh_wdata_txn_id),
      .mesh_wdata_data   (mesh_wdata_data),
      .mesh_wdata_byte_en(mesh_wdata_byte_en),
      .mesh_wdata_poison ('0),
      .slice_wdata_credit(slice_wdata_credit),
      .slice_rsp_valid   (slice_rsp_valid),
      .slice_rsp_opcode  (slice_rsp_opcode),
      .slice_rsp_txn_id  (slice_rsp_txn_id),
      .slice_rsp_data    (slice_rsp_data),
      .slice_rsp_poison  (slice_rsp_poison),
      .slice_rsp_status  (slice_rsp_status),
      .mesh_rsp_credit   (mesh_rsp_credit),
      .axi_arvalid       (axi_arvalid),
      .axi_arready       (axi_arready),
      .axi_arid          (axi_arid),
      .axi_araddr        (axi_araddr),
      .axi_arlen         (axi_arlen),
      .axi_arsize        (axi_arsize),
      .axi_arburst       (axi_arburst),
      .axi_arcache       (axi_arcache),
      .axi_arprot        (axi_arprot),
      .axi_rvalid        (axi_rvalid),
      .axi_rready        (axi_rready),
      .axi_rid           (axi_rid),
      .axi_rdata         (axi_rdata),
      .axi_rresp         (2'b00),
      .axi_rlast         (1'b1),
      .axi_ruser         ('0),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (axi_awready),
      .axi_awid          (axi_awid),
      .axi_awaddr        (axi_awaddr),
      .axi_awlen         (axi_awlen),
      .axi_awsize        (axi_awsize),
      .axi_awburst       (axi_awburst),
      .axi_awcache       (axi_awcache),
      .axi_awprot        (axi_awprot),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (axi_wready),
      .axi_wdata         (axi_wdata),
      .axi_wstrb         (axi_wstrb),
      .axi_wlast         (axi_wlast),
      .axi_wuser         (axi_wuser),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (axi_bready),
      .axi_bid           (axi_bid),
      .axi_bresp         (2'b00),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (4'hf),
      .apb_pprot         (3'b000),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .slice_irq         (slice_irq)
  );

  // The clock stays low for the first 20 ns, as in the reset testbench
  initial begin
    clk = 1'b0;
    #20;
    forever #5 clk = ~clk;
  end

  // ERRORS AND CHECKS
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  // The log is flushed at every line, because a gate-level run takes an hour
  task automatic note(input string message);
    $display("%s", message);
    $fflush();
  endtask

  task automatic report(input string message);
    errors++;
    if (errors <= 30) note($sformatf("ERROR cycle %0d: %s", cycle, message));
  endtask

  task automatic expect_true(input logic condition, input string message);
    checks++;
    if (condition !== 1'b1) report(message);
  endtask

  // DATA PATTERNS
  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value ^ (value >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    return x ^ (x >> 16);
  endfunction

  function automatic logic [511:0] pattern(input logic [41:0] line, input logic [31:0] salt);
    logic [511:0] data;
    for (int word = 0; word < 16; word++) begin
      data[32*word+:32] = mix(line[31:0] ^ {22'd0, line[41:32]} * 32'h9e37 ^ salt ^ (word << 24));
    end
    return data;
  endfunction

  function automatic logic [511:0] merge(input logic [511:0] old_data, input logic [511:0] new_data,
                                         input logic [63:0] byte_en);
    logic [511:0] data;
    for (int b = 0; b < 64; b++) data[8*b+:8] = byte_en[b] ? new_data[8*b+:8] : old_data[8*b+:8];
    return data;
  endfunction

  // LINE TABLE
  // image holds what every line must read as and memory what the AXI slave
  // holds. Both start from the same pattern.
  logic [41:0] line_addr[Lines];
  logic [511:0] image[Lines];
  logic [511:0] memory[Lines];

  function automatic logic [41:0] line_in_set(input int unsigned set, input int unsigned k);
    logic [SetBits-1:0] high;
    logic [SetBits-1:0] low;
    high = SetBits'(k + 1);
    low  = SetBits'(set) ^ high;
    return TagBase | (42'(high) << SetBits) | 42'(low);
  endfunction

  function automatic int line_index(input logic [41:0] line);
    for (int i = 0; i < Lines; i++) if (line_addr[i] === line) return i;
    return -1;
  endfunction

  initial begin
    for (int s = 0; s < FullSets; s++) begin
      for (int k = 0; k < LinesPerSet; k++) begin
        line_addr[s*LinesPerSet+k] = line_in_set((s * 73 + 5) % (1 << SetBits), k);
      end
    end
    for (int i = 0; i < SparseLines; i++) begin
      line_addr[FullSets*LinesPerSet+i] = line_in_set((i * 29 + 200) % (1 << SetBits), 40 + i);
    end
    for (int i = 0; i < Lines; i++) begin
      image[i]  = pattern(line_addr[i], 32'h6d65_6d30);
      memory[i] = image[i];
    end
  end

  // OPERATIONS
  // Queued by the sequence and issued in order as credits allow. The
  // expected data is taken from the image when an operation is sent, which
  // is its acceptance.
  logic [2:0] op_opcode[MaxOps];
  int op_line[MaxOps];
  logic [511:0] op_data[MaxOps];
  logic [63:0] op_byte_en[MaxOps];
  int unsigned op_queued = 0;
  int unsigned op_sent = 0;
  int unsigned op_answered = 0;
  logic op_pending[MaxOps];
  logic [511:0] op_expected[MaxOps];

  task automatic queue_op(input logic [2:0] opcode, input int line, input logic [511:0] data,
                          input logic [63:0] byte_en);
    if (op_queued == MaxOps) begin
      report("operation table full");
      return;
    end
    op_opcode[op_queued] = opcode;
    op_line[op_queued] = line;
    op_data[op_queued] = data;
    op_byte_en[op_queued] = byte_en;
    op_pending[op_queued] = 1'b0;
    op_queued++;
  endtask

  // AXI SLAVE STATE
  logic read_busy[AxiIds];
  int read_line[AxiIds];
  int unsigned read_due[AxiIds];
  logic write_busy[AxiIds];
  int write_line[AxiIds];
  int unsigned write_due[AxiIds];
  int aw_fifo_id[$];
  int aw_fifo_line[$];
  logic [511:0] w_fifo_data[$];
  logic [63:0] w_fifo_strb[$];
  int unsigned axi_reads = 0;
  logic [19:0] seen_attributes;
  int unsigned axi_writes = 0;

  initial begin
    for (int id = 0; id < AxiIds; id++) begin
      read_busy[id]  = 1'b0;
      write_busy[id] = 1'b0;
    end
  end

  function automatic logic line_busy(input int line);
    for (int id = 0; id < AxiIds; id++) begin
      if ((read_busy[id] && read_line[id] == line) || (write_busy[id] && write_line[id] == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // CONTROL OUTPUTS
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

  task automatic check_controls();
    for (int i = 0; i < Controls; i++) begin
      checks++;
      if (controls[i] !== 1'b0 && controls[i] !== 1'b1) begin
        report($sformatf("%s is %b", control_names[i], controls[i]));
      end else if (in_reset && controls[i] !== 1'b0) begin
        report($sformatf("%s is high in reset", control_names[i]));
      end
    end
  endtask

  // PORT STATE
  // Sampled at the falling edge, where every input and output holds the value
  // the next rising edge will see. Inputs change 1 ns after the rising edge.
  int unsigned req_credits = 0;
  int unsigned wdata_credits = 0;
  int unsigned rsp_credits_held = 0;
  int unsigned rsp_credits_owed = 0;
  int unsigned requests = 0;
  int unsigned reads_checked = 0;
  int unsigned completions_checked = 0;
  int unsigned lines_compared = 0;
  logic traffic_on = 1'b0;
  logic [31:0] lfsr = 32'h1;

  logic next_req_valid;
  logic [2:0] next_req_opcode;
  logic [41:0] next_req_addr;
  logic [11:0] next_req_txn_id;
  logic next_wdata_valid;
  logic [511:0] next_wdata_data;
  logic [63:0] next_wdata_byte_en;
  logic next_rsp_credit;
  logic next_arready;
  logic next_awready;
  logic next_wready;
  logic next_rvalid;
  logic [5:0] next_rid;
  logic [511:0] next_rdata;
  logic next_bvalid;
  logic [5:0] next_bid;

  // Previous AXI requests held without a handshake
  logic ar_held;
  logic [53:0] ar_held_value;
  logic aw_held;
  logic [53:0] aw_held_value;
  logic w_held;
  logic [584:0] w_held_value;

  initial begin
    mesh_req_valid = 1'b0;
    mesh_req_opcode = '0;
    mesh_req_addr = '0;
    mesh_req_txn_id = '0;
    mesh_req_partition = '0;
    mesh_req_signature = '0;
    mesh_wdata_valid = 1'b0;
    mesh_wdata_txn_id = '0;
    mesh_wdata_data = '0;
    mesh_wdata_byte_en = '0;
    mesh_rsp_credit = 1'b0;
    axi_arready = 1'b0;
    axi_rvalid = 1'b0;
    axi_rid = '0;
    axi_rdata = '0;
    axi_awready = 1'b0;
    axi_wready = 1'b0;
    axi_bvalid = 1'b0;
    axi_bid = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    ar_held = 1'b0;
    aw_held = 1'b0;
    w_held = 1'b0;
  end

  // MESH CREDITS AND RESPONSES
  task automatic mesh_side();
    if (slice_req_credit === 1'b1) begin
      req_credits++;
      expect_true(req_credits <= Credits, $sformatf("request credit %0d returned", req_credits));
    end
    if (slice_wdata_credit === 1'b1) begin
      wdata_credits++;
      expect_true(wdata_credits <= Credits, $sformatf("data credit %0d returned", wdata_credits));
    end

    if (slice_rsp_valid === 1'b1) begin
      int unsigned op;
      string message;
      op = slice_rsp_txn_id;
      expect_true(rsp_credits_held > 0, "response sent without a response credit");
      if (rsp_credits_held > 0) rsp_credits_held--;
      rsp_credits_owed++;
      checks++;
      if ($isunknown(slice_rsp_txn_id) || op >= op_queued || !op_pending[op]) begin
        report($sformatf("response to ID %h, which is not outstanding", slice_rsp_txn_id));
      end else begin
        op_pending[op] = 1'b0;
        op_answered++;
        expect_true(slice_rsp_status === 1'b0, $sformatf("ID %0d status %b", op, slice_rsp_status));
        expect_true(slice_rsp_poison === 8'h00, $sformatf("ID %0d poisoned", op));
        if (op_opcode[op] == OpRead) begin
          reads_checked++;
          message = $sformatf("read ID %0d of line %h", op, line_addr[op_line[op]]);
          expect_true(slice_rsp_opcode === 1'b0, {message, " answered as a completion"});
          expect_true(slice_rsp_data === op_expected[op], $sformatf(
                      "%s: data %h, expected %h", message, slice_rsp_data, op_expected[op]));
        end else begin
          completions_checked++;
          expect_true(slice_rsp_opcode === 1'b1, $sformatf("write ID %0d answered as a read", op));
          expect_true(slice_rsp_data === '0, $sformatf("completion ID %0d carries data", op));
        end
      end
    end

    // Every response credit is given back in the next cycle, and a granted
    // one may be spent from the cycle after its pulse
    if (mesh_rsp_credit === 1'b1) rsp_credits_held++;
    next_rsp_credit = 1'b0;
    if (rsp_credits_owed > 0) begin
      rsp_credits_owed--;
      next_rsp_credit = 1'b1;
    end

    // Issue in order, a write with its flit in the same cycle
    next_req_valid   = 1'b0;
    next_wdata_valid = 1'b0;
    if (traffic_on && op_sent < op_queued && req_credits > 0
        && (op_opcode[op_sent] == OpRead || wdata_credits > 0)) begin
      int unsigned op;
      int line;
      op = op_sent;
      line = op_line[op];
      next_req_valid = 1'b1;
      next_req_opcode = op_opcode[op];
      next_req_addr = line_addr[line];
      next_req_txn_id = 12'(op);
      req_credits--;
      if (op_opcode[op] == OpRead) begin
        op_expected[op] = image[line];
      end else begin
        wdata_credits--;
        next_wdata_valid = 1'b1;
        next_wdata_data = op_data[op];
        next_wdata_byte_en = op_byte_en[op];
        image[line] =
            merge(image[line], op_data[op], op_opcode[op] == OpWrite ? '1 : op_byte_en[op]);
      end
      op_pending[op] = 1'b1;
      op_sent++;
      requests++;
    end
  endtask

  // AXI SLAVE
  // Independent of the slice: one-beat bursts checked against the AXI4 rules
  // and the interface's constants, IDs and lines checked free, reads answered
  // out of order after 16 to 47 cycles, writes applied with their strobes.
  task automatic axi_read_side();
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1) begin
      int line;
      line = line_index(axi_araddr[47:6]);
      checks++;
      if ($isunknown(axi_arid) || read_busy[axi_arid]) begin
        report($sformatf("AR reuses read ID %h while it is outstanding", axi_arid));
      end else if (line < 0 || axi_araddr[5:0] !== 6'd0) begin
        report($sformatf("AR to address %h, not a line of the test", axi_araddr));
      end else begin
        expect_true(!line_busy(line), $sformatf(
                    "AR of line %h while it has a transaction", axi_araddr[47:6]));
        read_busy[axi_arid] = 1'b1;
        read_line[axi_arid] = line;
        read_due[axi_arid]  = cycle + 16 + lfsr[4:0];
      end
      seen_attributes = {axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot};
      expect_true(seen_attributes === Attributes, $sformatf("AR attributes %h", seen_attributes));
      axi_reads++;
    end

    // The oldest due read goes next, which reorders reads of unequal delay
    next_rvalid = axi_rvalid;
    next_rid = axi_rid;
    next_rdata = axi_rdata;
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1) begin
      read_busy[axi_rid] = 1'b0;
      next_rvalid = 1'b0;
    end
    if (!next_rvalid) begin
      int pick;
      pick = -1;
      for (int id = 0; id < AxiIds; id++) begin
        if (read_busy[id] && read_due[id] <= cycle && (pick < 0 || read_due[id] < read_due[pick])) begin
          pick = id;
        end
      end
      if (pick >= 0) begin
        next_rvalid = 1'b1;
        next_rid = 6'(pick);
        next_rdata = memory[read_line[pick]];
      end
    end
  endtask

  task automatic axi_write_side();
    if (axi_awvalid === 1'b1 && axi_awready === 1'b1) begin
      int line;
      line = line_index(axi_awaddr[47:6]);
      checks++;
      if ($isunknown(axi_awid) || write_busy[axi_awid]) begin
        report($sformatf("AW reuses write ID %h while it is outstanding", axi_awid));
      end else if (line < 0 || axi_awaddr[5:0] !== 6'd0) begin
        report($sformatf("AW to address %h, not a line of the test", axi_awaddr));
      end else begin
        expect_true(!line_busy(line), $sformatf(
                    "AW of line %h while it has a transaction", axi_awaddr[47:6]));
        write_busy[axi_awid] = 1'b1;
        write_line[axi_awid] = line;
        write_due[axi_awid]  = ~0;
        aw_fifo_id.push_back(axi_awid);
        aw_fifo_line.push_back(line);
      end
      seen_attributes = {axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot};
      expect_true(seen_attributes === Attributes, $sformatf("AW attributes %h", seen_attributes));
      axi_writes++;
    end

    // Every write here is a write-back, so its strobes are all set
    if (axi_wvalid === 1'b1 && axi_wready === 1'b1) begin
      expect_true(axi_wlast === 1'b1, "W beat without WLAST");
      expect_true(axi_wstrb === '1, $sformatf("W strobes %h on a write-back", axi_wstrb));
      expect_true(axi_wuser === 8'h00, $sformatf("W poison %h", axi_wuser));
      w_fifo_data.push_back(axi_wdata);
      w_fifo_strb.push_back(axi_wstrb);
    end

    // W beats pair with AW in AW order
    while (aw_fifo_id.size() > 0 && w_fifo_data.size() > 0) begin
      int id;
      int line;
      id = aw_fifo_id.pop_front();
      line = aw_fifo_line.pop_front();
      memory[line] = merge(memory[line], w_fifo_data.pop_front(), w_fifo_strb.pop_front());
      write_due[id] = cycle + 8 + lfsr[7:4];
    end

    next_bvalid = axi_bvalid;
    next_bid = axi_bid;
    if (axi_bvalid === 1'b1 && axi_bready === 1'b1) begin
      write_busy[axi_bid] = 1'b0;
      next_bvalid = 1'b0;
    end
    if (!next_bvalid) begin
      int pick;
      pick = -1;
      for (int id = 0; id < AxiIds; id++) begin
        if (write_busy[id] && write_due[id] <= cycle
            && (pick < 0 || write_due[id] < write_due[pick])) begin
          pick = id;
        end
      end
      if (pick >= 0) begin
        next_bvalid = 1'b1;
        next_bid = 6'(pick);
      end
    end
  endtask

  // A valid without its handshake must stay, with the same payload
  task automatic axi_stability();
    if (ar_held) begin
      expect_true(axi_arvalid === 1'b1 && {axi_arid, axi_araddr} === ar_held_value,
                  "AR valid or payload changed before its handshake");
    end
    if (aw_held) begin
      expect_true(axi_awvalid === 1'b1 && {axi_awid, axi_awaddr} === aw_held_value,
                  "AW valid or payload changed before its handshake");
    end
    if (w_held) begin
      expect_true(
          axi_wvalid === 1'b1 && {axi_wdata, axi_wstrb, axi_wlast, axi_wuser} === w_held_value,
          "W valid or payload changed before its handshake");
    end
    ar_held = axi_arvalid === 1'b1 && axi_arready !== 1'b1;
    ar_held_value = {axi_arid, axi_araddr};
    aw_held = axi_awvalid === 1'b1 && axi_awready !== 1'b1;
    aw_held_value = {axi_awid, axi_awaddr};
    w_held = axi_wvalid === 1'b1 && axi_wready !== 1'b1;
    w_held_value = {axi_wdata, axi_wstrb, axi_wlast, axi_wuser};
  endtask

  always @(negedge clk) begin
    cycle++;
    if (checking) check_controls();
    if (!in_reset) begin
      expect_true(slice_irq === 1'b0, "slice_irq raised");
      mesh_side();
      axi_stability();
      axi_read_side();
      axi_write_side();
      lfsr = {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
      next_arready = lfsr[2] | lfsr[3];
      next_awready = lfsr[5] | lfsr[6];
      next_wready = lfsr[8] | lfsr[9];
    end
    if (cycle % 1000 == 0) note($sformatf("progress: cycle %0d", cycle));
    if (cycle > WatchdogCycles) begin
      report($sformatf("watchdog after %0d cycles", WatchdogCycles));
      finish();
    end
  end

  always @(posedge clk) begin
    #1;
    if (!in_reset) begin
      mesh_req_valid = next_req_valid;
      mesh_req_opcode = next_req_opcode;
      mesh_req_addr = next_req_addr;
      mesh_req_txn_id = next_req_txn_id;
      mesh_req_partition = next_req_txn_id[3:0];
      mesh_req_signature = {next_req_txn_id[5:0], next_req_addr[5:0]};
      mesh_wdata_valid = next_wdata_valid;
      mesh_wdata_txn_id = next_req_txn_id;
      mesh_wdata_data = next_wdata_data;
      mesh_wdata_byte_en = next_wdata_byte_en;
      mesh_rsp_credit = next_rsp_credit;
      axi_arready = next_arready;
      axi_awready = next_awready;
      axi_wready = next_wready;
      axi_rvalid = next_rvalid;
      axi_rid = next_rid;
      axi_rdata = next_rdata;
      axi_bvalid = next_bvalid;
      axi_bid = next_bid;
    end
  end

  // APB MASTER
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data);
    @(posedge clk);
    #1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = data;
    @(posedge clk);
    #1;
    apb_penable = 1'b1;
    @(negedge clk);
    while (apb_pready !== 1'b1) @(negedge clk);
    read_data = apb_prdata;
    expect_true(apb_pslverr === 1'b0, $sformatf("PSLVERR on address %h", address));
    @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_expect(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] value;
    apb_access(1'b0, address, '0, value);
    expect_true(value === expected, $sformatf(
                "register %h reads %h, expected %h", address, value, expected));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drain();
    while (op_sent < op_queued || op_answered < op_sent) @(negedge clk);
  endtask

  // RESULTS
  task automatic finish();
    note($sformatf(
         "gls traffic: %0d requests, %0d reads and %0d completions checked",
         requests,
         reads_checked,
         completions_checked
         ));
    note($sformatf(
         "gls traffic: %0d AXI reads, %0d AXI writes, %0d lines compared after the clean",
         axi_reads,
         axi_writes,
         lines_compared
         ));
    note($sformatf("gls traffic: %0d checks in %0d cycles", checks, cycle));
    if (errors == 0) note("PASS gls_traffic");
    else note($sformatf("FAIL gls_traffic (%0d errors)", errors));
    $finish;
  endtask

  // SEQUENCE
  int unsigned release_cycle;
  int unsigned writes_before_clean;
  int unsigned clean_cycles;

  initial begin
    logic [31:0] value;
`ifdef VERILATOR
    // The Verilator build starts from random values, not X, so the synchronized reset
    // can start low and never fall. A few clocks with rst_n high, unchecked
    // and with assertions off, raise it first.
    rst_n = 1'b1;
    $assertoff;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b0;
    $asserton;
`else
    // rst_n is low from time zero, as in the reset testbench
    rst_n = 1'b0;
`endif
    #4 checking = 1'b1;
    check_controls();
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1 in_reset = 1'b0;
    release_cycle = cycle;

    // INITIALIZATION
    // The mesh grants its response credits, then the sweep ends and the
    // slice returns its own
    rsp_credits_owed = Credits;
    apb_expect(RegId, IdValue);
    apb_expect(RegParams, ParamsValue);
    value = '0;
    while (value[0] !== 1'b1) begin
      wait_cycles(32);
      apb_access(1'b0, RegStatus, '0, value);
    end
    while (req_credits < Credits || wdata_credits < Credits) @(negedge clk);
    note($sformatf(
         "gls traffic: init done and credits back %0d cycles after reset", cycle - release_cycle));

    // WRITES
    // Full-line writes of every line of the full sets, set by set in turn,
    // then partial writes, some to lines already written back
    for (int k = 0; k < LinesPerSet; k++) begin
      for (int s = 0; s < FullSets; s++) begin
        int line;
        line = s * LinesPerSet + k;
        queue_op(OpWrite, line, pattern(line_addr[line], 32'h0000_1000 + k), '0);
      end
    end
    for (int s = 0; s < FullSets; s++) begin
      for (int k = 0; k < 2; k++) begin
        int line;
        line = s * LinesPerSet + k * (LinesPerSet - 1);
        queue_op(OpPartial, line, pattern(line_addr[line], 32'h0000_2000 + k),
                 64'h00ff_0f0f_ff00_3c01 << (8 * s + k));
      end
    end
    for (int i = 0; i < SparseLines / 2; i++) begin
      int line;
      line = FullSets * LinesPerSet + i;
      queue_op(OpPartial, line, pattern(line_addr[line], 32'h0000_3000),
               64'hf0f0_0000_ffff_8001 >> i);
    end
    traffic_on = 1'b1;
    drain();

    // READS
    for (int i = 0; i < Lines; i++) queue_op(OpRead, i, '0, '0);
    drain();
    note($sformatf(
         "gls traffic: writes and reads done %0d cycles after reset, %0d AXI writes",
         cycle - release_cycle,
         axi_writes
         ));

    // CLEAN
    writes_before_clean = axi_writes;
    expect_true(writes_before_clean >= FullSets * SpillPerSet, $sformatf(
                "%0d write-backs before the clean, at least %0d expected",
                writes_before_clean,
                FullSets * SpillPerSet
                ));
    clean_cycles = cycle;
    apb_access(1'b1, RegMaintCmd, 32'(CleanAll), value);
    value = '0;
    while (value[1] !== 1'b1) begin
      wait_cycles(64);
      apb_access(1'b0, RegMaintStatus, '0, value);
    end
    clean_cycles = cycle - clean_cycles;
    expect_true(value[5:0] === 6'b000010, $sformatf("MAINT_STATUS %h after the clean", value));
    apb_expect(RegErrStatus, 32'h0);

    // Every line must now be in memory as the image holds it
    for (int i = 0; i < Lines; i++) begin
      lines_compared++;
      expect_true(memory[i] === image[i], $sformatf(
                  "line %h in memory %h, expected %h", line_addr[i], memory[i], image[i]));
    end
    for (int id = 0; id < AxiIds; id++) begin
      expect_true(!read_busy[id] && !write_busy[id], $sformatf("AXI ID %0d outstanding", id));
    end
    expect_true(req_credits == Credits && wdata_credits == Credits, $sformatf(
                "%0d request and %0d write-data credits held at the end", req_credits, wdata_credits
                ));
    note($sformatf(
         "gls traffic: clean done in %0d cycles, %0d AXI writes after it started",
         clean_cycles,
         axi_writes - writes_before_clean
         ));
    finish();
  end

endmodule
