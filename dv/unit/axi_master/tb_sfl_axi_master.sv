// Random test of the AXI master against a reordering slave model.
module tb_sfl_axi_master
  import sfl_pkg::*;
#(
    parameter int unsigned AxiIdBits = AxiIdBitsDefault
);

  localparam int unsigned Ids = 1 << AxiIdBits;
  localparam int unsigned Tags = 64;
  localparam int unsigned ReadsPerPhase = 2500;
  localparam int unsigned WritesPerPhase = 2500;
  localparam int unsigned StaleBeats = 12;
  localparam int unsigned TimeoutCycles = 200000;

  typedef logic [AxiIdBits-1:0] axi_id_t;

  // SLAVE RECORDS
  typedef struct {
    axi_id_t    id;
    line_addr_t addr;
    longint     ready_at;
  } pending_t;

  typedef struct {
    logic       stray;
    axi_id_t    id;
    logic [1:0] resp;
    line_addr_t addr;
  } event_exp_t;

  typedef struct {
    line_data_t data;
    poison_t    poison;
    logic       error;
  } read_exp_t;

  typedef struct {
    line_data_t data;
    byte_en_t   strobe;
    poison_t    poison;
  } write_exp_t;

  typedef struct {
    line_data_t data;
    byte_en_t   strobe;
    poison_t    poison;
    logic       last;
  } w_beat_t;

  logic clk;
  logic rst_n;

  logic mshr_axi_read_req_valid;
  axi_read_req_t mshr_axi_read_req;
  logic axi_mshr_read_req_ready;
  logic axi_mshr_read_rsp_valid;
  axi_read_rsp_t axi_mshr_read_rsp;
  logic mshr_axi_read_rsp_ready;
  logic axi_mshr_accept_valid;
  mshr_index_t axi_mshr_accept_tag;
  logic wbb_axi_write_req_valid;
  axi_write_req_t wbb_axi_write_req;
  logic axi_wbb_write_req_ready;
  logic axi_wbb_write_rsp_valid;
  axi_write_rsp_t axi_wbb_write_rsp;
  logic axi_arvalid;
  logic axi_arready;
  logic [AxiIdBits-1:0] axi_arid;
  logic [PhysAddrBits-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_rvalid;
  logic axi_rready;
  logic [AxiIdBits-1:0] axi_rid;
  logic [LineBits-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic [Granules-1:0] axi_ruser;
  logic axi_awvalid;
  logic axi_awready;
  logic [AxiIdBits-1:0] axi_awid;
  logic [PhysAddrBits-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_wvalid;
  logic axi_wready;
  logic [LineBits-1:0] axi_wdata;
  logic [LineBytes-1:0] axi_wstrb;
  logic axi_wlast;
  logic [Granules-1:0] axi_wuser;
  logic axi_bvalid;
  logic axi_bready;
  logic [AxiIdBits-1:0] axi_bid;
  logic [1:0] axi_bresp;
  err_event_t axi_read_err_event;
  err_event_t axi_write_err_event;

  sfl_axi_master #(
      .AxiIdBits(AxiIdBits)
  ) u_dut (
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
      .axi_wbb_write_rsp      (axi_wbb_write_rsp),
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
      .axi_read_err_event     (axi_read_err_event),
      .axi_write_err_event    (axi_write_err_event)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SCOREBOARD STATE
  int errors;
  int checks;
  longint cycle;
  bit in_reset;
  bit traffic_on;

  // weights in percent, changed per phase
  int read_issue_pct;
  int write_issue_pct;
  int ar_ready_pct;
  int r_rsp_ready_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int stray_pct;
  int error_pct;
  int max_latency;

  // clients
  bit read_tag_busy[Tags];
  line_addr_t read_tag_addr[Tags];
  bit write_tag_busy[Tags];
  line_addr_t write_tag_addr[Tags];
  bit line_live[line_addr_t];
  bit read_tag_pushed[Tags];  // push into the R FIFO reported in an earlier cycle
  bit push_expect;
  int push_expect_tag;
  int pushes_seen;
  int reads_issued;
  int reads_returned;
  int writes_issued;
  int writes_returned;
  int phase_reads;
  int phase_writes;

  // slave
  bit slave_read_busy[Ids];
  bit slave_write_busy[Ids];
  pending_t read_pending[$];
  pending_t b_pending[$];
  pending_t aw_queue[$];
  w_beat_t w_queue[$];
  read_exp_t read_exp[line_addr_t];
  write_exp_t write_exp[line_addr_t];
  logic write_err_exp[line_addr_t];
  event_exp_t read_events[$];
  event_exp_t write_events[$];
  bit r_stray_pending;
  bit b_stray_pending;
  line_addr_t r_addr_pending;
  line_addr_t b_addr_pending;
  pending_t stale_reads[$];
  pending_t stale_writes[$];
  int strays_sent;
  int rready_low_cycles;
  bit drop_read_req;
  bit drop_write_req;
  bit drop_r;
  bit drop_b;
  longint last_phase_cycles;
  int error_events_seen;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int i = 0; i < LineBits / 32; i++) line[i*32+:32] = $urandom;
    return line;
  endfunction

  function automatic line_addr_t fresh_line();
    line_addr_t addr;
    do begin
      addr = {$urandom, $urandom};
    end while (line_live.exists(
        addr
    ));
    line_live[addr] = 1'b1;
    return addr;
  endfunction

  function automatic logic [1:0] random_resp();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick >= error_pct) return AxiRespOkay;
    return 2'($urandom_range(1, 3));
  endfunction

  function automatic bit pick_stray_id(bit busy[Ids], output axi_id_t id);
    int tries;
    for (tries = 0; tries < 16; tries++) begin
      id = axi_id_t'($urandom_range(0, Ids - 1));
      if (!busy[id]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int read_tag_of(line_addr_t addr);
    for (int i = 0; i < Tags; i++) if (read_tag_busy[i] && read_tag_addr[i] == addr) return i;
    return -1;
  endfunction

  function automatic int free_tag(bit busy[Tags]);
    int start;
    start = $urandom_range(0, Tags - 1);
    for (int i = 0; i < Tags; i++) begin
      if (!busy[(start+i)%Tags]) return (start + i) % Tags;
    end
    return -1;
  endfunction

  // DRIVE INPUTS FOR ONE CYCLE
  // Transfers taken at the last edge are retired first.
  task automatic drive();
    int tag;
    axi_id_t id;
    bit stray_window;

    // strays only while a phase still issues, so that it can drain
    stray_window = phase_reads > 0 || phase_writes > 0;
    if (drop_read_req) mshr_axi_read_req_valid = 1'b0;
    if (drop_write_req) wbb_axi_write_req_valid = 1'b0;
    if (drop_r) begin
      axi_rvalid = 1'b0;
      r_stray_pending = 1'b0;
    end
    if (drop_b) begin
      axi_bvalid = 1'b0;
      b_stray_pending = 1'b0;
    end
    drop_read_req = 1'b0;
    drop_write_req = 1'b0;
    drop_r = 1'b0;
    drop_b = 1'b0;

    // MSHR read requests
    if (!mshr_axi_read_req_valid && traffic_on && phase_reads > 0 && $urandom_range(
            0, 99
        ) < read_issue_pct) begin
      tag = free_tag(read_tag_busy);
      if (tag >= 0) begin
        read_tag_busy[tag] = 1'b1;
        read_tag_addr[tag] = fresh_line();
        mshr_axi_read_req_valid = 1'b1;
        mshr_axi_read_req.tag = mshr_index_t'(tag);
        mshr_axi_read_req.addr = read_tag_addr[tag];
        phase_reads--;
      end
    end
    mshr_axi_read_rsp_ready = $urandom_range(0, 99) < r_rsp_ready_pct;

    // write-back requests
    if (!wbb_axi_write_req_valid && traffic_on && phase_writes > 0 && $urandom_range(
            0, 99
        ) < write_issue_pct) begin
      tag = free_tag(write_tag_busy);
      if (tag >= 0) begin
        write_exp_t expect_write;
        write_tag_busy[tag] = 1'b1;
        write_tag_addr[tag] = fresh_line();
        expect_write.data = random_line();
        expect_write.strobe = ($urandom_range(0, 1) == 0) ? '1 : {$urandom, $urandom};
        expect_write.poison = poison_t'($urandom);
        write_exp[write_tag_addr[tag]] = expect_write;
        wbb_axi_write_req_valid = 1'b1;
        wbb_axi_write_req.tag = tracker_index_t'(tag);
        wbb_axi_write_req.addr = write_tag_addr[tag];
        wbb_axi_write_req.data = expect_write.data;
        wbb_axi_write_req.strobe = expect_write.strobe;
        wbb_axi_write_req.poison = expect_write.poison;
        phase_writes--;
      end
    end

    // R beat, with stale and stray beats
    if (!axi_rvalid) begin
      if (stale_reads.size() > 0) begin
        axi_rvalid = 1'b1;
        axi_rid = stale_reads[0].id;
        axi_rresp = random_resp();
        axi_rdata = random_line();
        axi_ruser = poison_t'($urandom);
        r_stray_pending = 1'b1;
        void'(stale_reads.pop_front());
      end else if (stray_window && $urandom_range(
              0, 99
          ) < stray_pct && pick_stray_id(
              slave_read_busy, id
          )) begin
        axi_rvalid = 1'b1;
        axi_rid = id;
        axi_rresp = random_resp();
        axi_rdata = random_line();
        axi_ruser = poison_t'($urandom);
        r_stray_pending = 1'b1;
      end else begin
        int ready_count;
        int chosen;
        ready_count = 0;
        chosen = -1;
        foreach (read_pending[i]) if (read_pending[i].ready_at <= cycle) ready_count++;
        if (ready_count > 0) begin
          int pick;
          int seen;
          pick = $urandom_range(0, ready_count - 1);
          seen = 0;
          foreach (read_pending[i]) begin
            if (read_pending[i].ready_at <= cycle) begin
              if (seen == pick) begin
                chosen = i;
              end
              seen++;
            end
          end
        end
        if (chosen >= 0) begin
          axi_rvalid = 1'b1;
          axi_rid = read_pending[chosen].id;
          axi_rresp = random_resp();
          axi_rdata = random_line();
          axi_ruser = poison_t'($urandom);
          r_addr_pending = read_pending[chosen].addr;
          r_stray_pending = 1'b0;
          read_pending.delete(chosen);
        end
      end
    end

    // B beat, with stale and stray beats
    if (!axi_bvalid) begin
      if (stale_writes.size() > 0) begin
        axi_bvalid = 1'b1;
        axi_bid = stale_writes[0].id;
        axi_bresp = random_resp();
        b_stray_pending = 1'b1;
        void'(stale_writes.pop_front());
      end else if (stray_window && $urandom_range(
              0, 99
          ) < stray_pct && pick_stray_id(
              slave_write_busy, id
          )) begin
        axi_bvalid = 1'b1;
        axi_bid = id;
        axi_bresp = random_resp();
        b_stray_pending = 1'b1;
      end else begin
        int ready_count;
        int chosen;
        ready_count = 0;
        chosen = -1;
        foreach (b_pending[i]) if (b_pending[i].ready_at <= cycle) ready_count++;
        if (ready_count > 0) begin
          int pick;
          int seen;
          pick = $urandom_range(0, ready_count - 1);
          seen = 0;
          foreach (b_pending[i]) begin
            if (b_pending[i].ready_at <= cycle) begin
              if (seen == pick) begin
                chosen = i;
              end
              seen++;
            end
          end
        end
        if (chosen >= 0) begin
          axi_bvalid = 1'b1;
          axi_bid = b_pending[chosen].id;
          axi_bresp = random_resp();
          b_addr_pending = b_pending[chosen].addr;
          b_stray_pending = 1'b0;
          b_pending.delete(chosen);
        end
      end
    end

    // A stray beat must stay stray, so no new address phase is taken while one waits.
    axi_arready = !r_stray_pending && $urandom_range(0, 99) < ar_ready_pct;
    axi_awready = !b_stray_pending && $urandom_range(0, 99) < aw_ready_pct;
    axi_wready  = $urandom_range(0, 99) < w_ready_pct;
  endtask

  // SAMPLE HANDSHAKES OF ONE CYCLE
  task automatic sample ();
    event_exp_t expect_event;
    int pushed_tag;

    // A beat taken at R is pushed into the R FIFO, and reported to the MSHR file, one cycle later.
    checks++;
    pushed_tag = -1;
    if (push_expect) begin
      if (!axi_mshr_accept_valid) fail("R beat pushed without its report");
      else if (int'(axi_mshr_accept_tag) != push_expect_tag)
        fail($sformatf("push reported for tag %0d, expected %0d", axi_mshr_accept_tag,
                       push_expect_tag));
      else pushed_tag = push_expect_tag;
    end else if (axi_mshr_accept_valid) begin
      fail($sformatf("push reported for tag %0d with no R beat", axi_mshr_accept_tag));
    end
    push_expect = 1'b0;

    // AR
    if (axi_arvalid && axi_arready) begin
      pending_t entry;
      checks++;
      if (slave_read_busy[axi_arid]) fail($sformatf("AR ID %0d already in flight", axi_arid));
      if (!line_live.exists(axi_araddr[PhysAddrBits-1:LineOffsetBits]))
        fail("AR for a line nobody asked for");
      slave_read_busy[axi_arid] = 1'b1;
      entry.id = axi_arid;
      entry.addr = axi_araddr[PhysAddrBits-1:LineOffsetBits];
      entry.ready_at = cycle + longint'($urandom_range(1, max_latency));
      read_pending.push_back(entry);
    end

    // R
    if (axi_rvalid && axi_rready) begin
      expect_event.stray = r_stray_pending;
      expect_event.id = axi_rid;
      expect_event.resp = axi_rresp;
      expect_event.addr = r_addr_pending;
      if (r_stray_pending) begin
        read_events.push_back(expect_event);
        strays_sent++;
      end else begin
        read_exp_t expect_read;
        slave_read_busy[axi_rid] = 1'b0;
        expect_read.data = axi_rdata;
        expect_read.poison = axi_ruser;
        expect_read.error = axi_rresp != AxiRespOkay;
        read_exp[r_addr_pending] = expect_read;
        push_expect = 1'b1;
        push_expect_tag = read_tag_of(r_addr_pending);
        if (axi_rresp != AxiRespOkay) read_events.push_back(expect_event);
      end
      drop_r = 1'b1;
    end

    // read requests and returns
    if (mshr_axi_read_req_valid && axi_mshr_read_req_ready) begin
      drop_read_req = 1'b1;
      reads_issued++;
    end
    if (axi_mshr_read_rsp_valid && mshr_axi_read_rsp_ready) begin
      int tag;
      line_addr_t addr;
      checks++;
      tag = int'(axi_mshr_read_rsp.tag);
      if (!read_tag_busy[tag]) begin
        fail($sformatf("read return for idle tag %0d", tag));
      end else begin
        addr = read_tag_addr[tag];
        if (!read_tag_pushed[tag]) fail($sformatf("read return for tag %0d in its push cycle", tag));
        read_tag_pushed[tag] = 1'b0;
        if (!read_exp.exists(addr)) begin
          fail($sformatf("read return for tag %0d before its R beat", tag));
        end else begin
          if (axi_mshr_read_rsp.data !== read_exp[addr].data) fail("read data mismatch");
          if (axi_mshr_read_rsp.poison !== read_exp[addr].poison) fail("read poison mismatch");
          if (axi_mshr_read_rsp.error !== read_exp[addr].error) fail("read error flag mismatch");
          read_exp.delete(addr);
        end
        read_tag_busy[tag] = 1'b0;
        line_live.delete(addr);
        reads_returned++;
      end
    end

    // AW and W
    if (axi_awvalid && axi_awready) begin
      pending_t entry;
      checks++;
      if (slave_write_busy[axi_awid]) fail($sformatf("AW ID %0d already in flight", axi_awid));
      slave_write_busy[axi_awid] = 1'b1;
      entry.id = axi_awid;
      entry.addr = axi_awaddr[PhysAddrBits-1:LineOffsetBits];
      entry.ready_at = 0;
      aw_queue.push_back(entry);
    end
    if (axi_wvalid && axi_wready) begin
      w_beat_t beat;
      beat.data   = axi_wdata;
      beat.strobe = axi_wstrb;
      beat.poison = axi_wuser;
      beat.last   = axi_wlast;
      w_queue.push_back(beat);
    end
    if (wbb_axi_write_req_valid && axi_wbb_write_req_ready) begin
      drop_write_req = 1'b1;
      writes_issued++;
    end
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      pending_t entry;
      w_beat_t  beat;
      entry = aw_queue.pop_front();
      beat  = w_queue.pop_front();
      checks++;
      if (!write_exp.exists(entry.addr)) begin
        fail("AW for a line nobody wrote");
      end else begin
        if (beat.data !== write_exp[entry.addr].data) fail("W data mismatch");
        if (beat.strobe !== write_exp[entry.addr].strobe) fail("W strobe mismatch");
        if (beat.poison !== write_exp[entry.addr].poison) fail("W poison mismatch");
        if (beat.last !== 1'b1) fail("WLAST low");
      end
      entry.ready_at = cycle + longint'($urandom_range(1, max_latency));
      b_pending.push_back(entry);
    end

    // B
    if (axi_bvalid && axi_bready) begin
      expect_event.stray = b_stray_pending;
      expect_event.id = axi_bid;
      expect_event.resp = axi_bresp;
      expect_event.addr = b_addr_pending;
      if (b_stray_pending) begin
        write_events.push_back(expect_event);
        strays_sent++;
      end else begin
        slave_write_busy[axi_bid] = 1'b0;
        write_err_exp[b_addr_pending] = axi_bresp != AxiRespOkay;
        if (axi_bresp != AxiRespOkay) write_events.push_back(expect_event);
      end
      drop_b = 1'b1;
    end

    // write returns
    if (axi_wbb_write_rsp_valid) begin
      int tag;
      line_addr_t addr;
      checks++;
      tag = int'(axi_wbb_write_rsp.tag);
      if (!write_tag_busy[tag]) begin
        fail($sformatf("write return for idle tag %0d", tag));
      end else begin
        addr = write_tag_addr[tag];
        if (!write_err_exp.exists(addr)) begin
          fail($sformatf("write return for tag %0d before its B beat", tag));
        end else begin
          if (axi_wbb_write_rsp.error !== write_err_exp[addr]) fail("write error flag mismatch");
          write_err_exp.delete(addr);
        end
        write_exp.delete(addr);
        write_tag_busy[tag] = 1'b0;
        line_live.delete(addr);
        writes_returned++;
      end
    end

    if (!axi_rready) rready_low_cycles++;

    if (pushed_tag >= 0) begin
      read_tag_pushed[pushed_tag] = 1'b1;
      pushes_seen++;
    end

    // error events, in beat order per channel
    if (axi_read_err_event.valid) check_event(axi_read_err_event, read_events, 1'b0);
    if (axi_write_err_event.valid) check_event(axi_write_err_event, write_events, 1'b1);
  endtask

  task automatic check_event(err_event_t observed, ref event_exp_t expected[$],
                             input logic channel);
    event_exp_t expect_event;
    checks++;
    error_events_seen++;
    if (expected.size() == 0) begin
      fail($sformatf("unexpected error event on channel %0d", channel));
      return;
    end
    expect_event = expected.pop_front();
    if (expect_event.stray) begin
      if (observed.kind != ERR_AXI_STRAY) fail("stray beat recorded with a wrong kind");
      if (observed.addr != '0) fail("stray record carries an address");
    end else begin
      if (observed.kind != (channel ? ERR_AXI_WRITE : ERR_AXI_READ))
        fail("error response recorded with a wrong kind");
      if (observed.addr != expect_event.addr) fail("error record address mismatch");
    end
    if (observed.id != TxnIdBits'(expect_event.id)) fail("error record ID mismatch");
    if (observed.detail != {5'b00000, channel, expect_event.resp}) begin
      fail("error record response mismatch");
    end
  endtask

  function automatic void clear_models();
    foreach (read_tag_busy[i]) read_tag_busy[i] = 1'b0;
    foreach (read_tag_pushed[i]) read_tag_pushed[i] = 1'b0;
    push_expect = 1'b0;
    foreach (write_tag_busy[i]) write_tag_busy[i] = 1'b0;
    foreach (slave_read_busy[i]) slave_read_busy[i] = 1'b0;
    foreach (slave_write_busy[i]) slave_write_busy[i] = 1'b0;
    line_live.delete();
    read_pending.delete();
    b_pending.delete();
    aw_queue.delete();
    w_queue.delete();
    read_exp.delete();
    write_exp.delete();
    write_err_exp.delete();
    read_events.delete();
    write_events.delete();
    r_stray_pending = 1'b0;
    b_stray_pending = 1'b0;
    drop_read_req = 1'b0;
    drop_write_req = 1'b0;
    drop_r = 1'b0;
    drop_b = 1'b0;
    mshr_axi_read_req_valid = 1'b0;
    wbb_axi_write_req_valid = 1'b0;
    axi_rvalid = 1'b0;
    axi_bvalid = 1'b0;
    mshr_axi_read_req = '0;
    wbb_axi_write_req = '0;
  endfunction

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      cycle++;
      if (!in_reset) begin
        drive();
        #1;
        sample ();
      end
    end
  endtask

  function automatic bit drained();
    return phase_reads == 0 && phase_writes == 0 && reads_issued == reads_returned &&
        writes_issued == writes_returned && !mshr_axi_read_req_valid &&
        !wbb_axi_write_req_valid && !axi_rvalid && !axi_bvalid &&
        read_events.size() == 0 && write_events.size() == 0 && stale_reads.size() == 0 &&
        stale_writes.size() == 0;
  endfunction

  task automatic run_phase(string name, int reads, int writes);
    longint start;
    phase_reads = reads;
    phase_writes = writes;
    traffic_on = 1'b1;
    start = cycle;
    while (!drained() && cycle - start < TimeoutCycles) run_cycles(1);
    run_cycles(8);
    if (!drained()) fail($sformatf("phase %s did not drain", name));
    last_phase_cycles = cycle - start;
    $display("phase %s: %0d cycles, reads %0d/%0d, writes %0d/%0d", name, cycle - start,
             reads_returned, reads_issued, writes_returned, writes_issued);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    clear_models();
    run_cycles(cycles);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  // STIMULUS
  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    reads_issued = 0;
    reads_returned = 0;
    writes_issued = 0;
    writes_returned = 0;
    strays_sent = 0;
    pushes_seen = 0;
    rready_low_cycles = 0;
    error_events_seen = 0;
    traffic_on = 1'b0;
    in_reset = 1'b1;
    axi_rlast = 1'b1;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_ruser = '0;
    axi_bid = '0;
    axi_bresp = '0;
    axi_arready = 1'b0;
    axi_awready = 1'b0;
    axi_wready = 1'b0;
    mshr_axi_read_rsp_ready = 1'b0;
    clear_models();
    // power-up: an edge on rst_n sets every flop before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    // full rate, no backpressure, short latency
    read_issue_pct = 100;
    write_issue_pct = 100;
    ar_ready_pct = 100;
    r_rsp_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    stray_pct = 0;
    error_pct = 0;
    max_latency = 8;
    run_phase("streaming", ReadsPerPhase, WritesPerPhase);
    // a full ID pool covers the streaming round trip
    if (AxiIdBits >= 5 && last_phase_cycles > longint'(ReadsPerPhase + ReadsPerPhase / 8 + 100))
      fail($sformatf(
           "streaming took %0d cycles, below one read and one write per cycle", last_phase_cycles));

    // random backpressure everywhere, errors and strays, long reordering
    read_issue_pct = 60;
    write_issue_pct = 60;
    ar_ready_pct = 50;
    r_rsp_ready_pct = 40;
    aw_ready_pct = 40;
    w_ready_pct = 60;
    stray_pct = 3;
    error_pct = 15;
    max_latency = 200;
    run_phase("backpressure", ReadsPerPhase, WritesPerPhase);

    // slow return side so every ID is in flight and the R FIFO fills
    read_issue_pct = 100;
    write_issue_pct = 100;
    ar_ready_pct = 90;
    r_rsp_ready_pct = 10;
    aw_ready_pct = 90;
    w_ready_pct = 90;
    stray_pct = 1;
    error_pct = 5;
    max_latency = 400;
    run_phase("saturation", ReadsPerPhase, WritesPerPhase);

    // reset in the middle of traffic, then stale beats of the old transactions
    phase_reads  = ReadsPerPhase;
    phase_writes = WritesPerPhase;
    traffic_on   = 1'b1;
    run_cycles(300);
    foreach (read_pending[i])
    if (stale_reads.size() < StaleBeats) stale_reads.push_back(read_pending[i]);
    foreach (b_pending[i])
    if (stale_writes.size() < StaleBeats) stale_writes.push_back(b_pending[i]);
    begin
      pending_t keep_reads [$];
      pending_t keep_writes[$];
      keep_reads  = stale_reads;
      keep_writes = stale_writes;
      apply_reset(5);
      stale_reads  = keep_reads;
      stale_writes = keep_writes;
    end
    reads_issued = reads_returned;
    writes_issued = writes_returned;
    traffic_on = 1'b0;
    run_cycles(4 * StaleBeats);
    if (stale_reads.size() != 0 || stale_writes.size() != 0) fail("stale beats not taken");
    run_phase("after reset", ReadsPerPhase, WritesPerPhase);

    if (errors == 0 && checks > 0 && strays_sent > 0 && error_events_seen > 0 &&
        rready_low_cycles > 0 && pushes_seen >= reads_returned) begin
      $display("PASS tb_sfl_axi_master: %0d checks, %0d reads, %0d writes, %0d strays, %0d stalls",
               checks, reads_returned, writes_returned, strays_sent, rready_low_cycles);
      $finish;
    end else begin
      $fatal(1,
             "FAIL tb_sfl_axi_master: %0d errors, %0d checks, %0d strays, %0d events, %0d stalls",
             errors, checks, strays_sent, error_events_seen, rready_low_cycles);
    end
  end

endmodule
