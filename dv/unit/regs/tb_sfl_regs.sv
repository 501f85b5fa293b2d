// Register file and error records against a cycle model of the register map.
module tb_sfl_regs
  import sfl_pkg::*;
#(
    parameter int unsigned Seed = 1,
    parameter bit CheckCeClear = 1'b0,  // write the correctable-error counters too
    parameter int unsigned Transfers = 30000
);

  typedef logic [31:0] word_t;

  // DUT
  logic                                               clk;
  logic                                               rst_n;
  logic                                               apb_psel;
  logic                                               apb_penable;
  logic                                               apb_pwrite;
  logic           [          11:0]                    apb_paddr;
  logic           [          31:0]                    apb_pwdata;
  logic           [           3:0]                    apb_pstrb;
  logic           [           2:0]                    apb_pprot;
  logic           [          31:0]                    apb_prdata;
  logic                                               apb_pready;
  logic                                               apb_pslverr;
  cfg_t                                               regs_cfg;
  cfg_live_t                                          regs_cfg_live;
  logic                                               regs_pipe_commit_req;
  logic                                               pipe_regs_commit_ack;
  maint_cmd_t                                         regs_maint_cmd;
  maint_status_t                                      maint_status;
  occupancy_t     [Partitions-1:0]                    part_regs_occupancy;
  logic           [Partitions-1:0][MissCountBits-1:0] part_regs_misses;
  logic           [Partitions-1:0][ SelectorBits-1:0] part_regs_selectors;
  logic                                               pred_srrip_force;
  logic                                               regs_pred_force_clear;
  sampler_drops_t                                     sampler_regs_drops;
  err_status_t                                        err_regs_status;
  err_ctrl_t                                          regs_err_ctrl;
  err_event_t     [ErrSources-1:0]                    err_events;
  logic                                               slice_irq;

  sfl_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .regs_cfg             (regs_cfg),
      .regs_cfg_live        (regs_cfg_live),
      .regs_pipe_commit_req (regs_pipe_commit_req),
      .pipe_regs_commit_ack (pipe_regs_commit_ack),
      .regs_maint_cmd       (regs_maint_cmd),
      .maint_status         (maint_status),
      .part_regs_occupancy  (part_regs_occupancy),
      .part_regs_misses     (part_regs_misses),
      .part_regs_selectors  (part_regs_selectors),
      .pred_srrip_force     (pred_srrip_force),
      .regs_pred_force_clear(regs_pred_force_clear),
      .sampler_regs_drops   (sampler_regs_drops),
      .err_regs_status      (err_regs_status),
      .regs_err_ctrl        (regs_err_ctrl)
  );

  sfl_err_rec u_err_rec (
      .clk            (clk),
      .rst_n          (rst_n),
      .err_events     (err_events),
      .err_regs_status(err_regs_status),
      .regs_err_ctrl  (regs_err_ctrl),
      .slice_irq      (slice_irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REGISTER MODEL
  // Written from the register map: offsets, reset values, access types and field positions.
  word_t        m_policy;
  word_t        m_part_group;
  word_t        m_way_mask       [Partitions];
  word_t        m_quota          [Partitions];
  word_t        a_policy;
  word_t        a_part_group;
  word_t        a_way_mask       [Partitions];
  word_t        a_quota          [Partitions];
  word_t        m_pred_reset;
  word_t        m_sampler;
  word_t        m_scrub;
  word_t        m_addr_lo;
  word_t        m_addr_hi;
  word_t        m_arg;
  word_t        m_irq_enable;
  word_t        m_last_cmd;
  bit           m_commit_pending;
  bit           m_ready;
  bit           m_error;
  word_t        m_rdata;

  // error model
  logic  [13:0] e_status;
  bit           e_valid;
  bit           e_overflow;
  bit           e_multiple;
  int           e_type;
  word_t        e_addr_lo;
  word_t        e_addr_hi;
  word_t        e_set;
  word_t        e_way;
  word_t        e_id;
  word_t        e_detail;
  bit           e_dirty;
  bit           e_occ;
  int           e_tag_count;
  int           e_data_count;
  bit           e_irq;
  err_event_t   [ErrSources-1:0] e_events;  // driven a cycle earlier, as the record registers them

  localparam word_t ArgMask = 32'h0300_0000 | 32'h000F_0000 | word_t'((1 << SetBits) - 1);
  localparam word_t SetMask = word_t'((1 << SetBits) - 1);

  function automatic void model_reset();
    m_policy = 32'h0000_00F4;
    m_part_group = 32'hE4E4_E4E4;
    for (int p = 0; p < Partitions; p++) begin
      m_way_mask[p] = 32'h0000_FFFF;
      m_quota[p] = 32'hFFFF_0000;
    end
    a_policy = m_policy;
    a_part_group = m_part_group;
    a_way_mask = m_way_mask;
    a_quota = m_quota;
    m_pred_reset = 32'h60;
    m_sampler = 0;
    m_scrub = 0;
    m_addr_lo = 0;
    m_addr_hi = 0;
    m_arg = 0;
    m_irq_enable = 32'h0000_3FF4;
    m_last_cmd = 0;
    m_commit_pending = 0;
    m_ready = 0;
    m_error = 0;
    m_rdata = 0;
    e_status = 0;
    e_valid = 0;
    e_overflow = 0;
    e_multiple = 0;
    e_type = 0;
    e_addr_lo = 0;
    e_addr_hi = 0;
    e_set = 0;
    e_way = 0;
    e_id = 0;
    e_detail = 0;
    e_dirty = 0;
    e_occ = 0;
    e_tag_count = 0;
    e_data_count = 0;
    e_irq = 0;
    e_events = '0;
  endfunction

  // 0 unmapped, 1 read-only, 2 writable
  function automatic int model_access(logic [11:0] addr);
    int offset;
    offset = int'(addr);
    if (addr[1:0] != 0) return 0;
    if (offset >= 'h100 && offset < 'h180) return 2;
    if (offset >= 'h200 && offset < 'h2C0) return 1;
    case (offset)
      'h000, 'h004, 'h024, 'h028, 'h05C, 'h060, 'h064, 'h068, 'h078: return 1;
      'h008, 'h00C, 'h010, 'h014, 'h018, 'h01C, 'h020, 'h030, 'h034, 'h038, 'h03C, 'h040, 'h050,
          'h054, 'h058, 'h070, 'h074:
      return 2;
      default: return 0;
    endcase
  endfunction

  function automatic word_t model_read(logic [11:0] addr);
    int offset;
    int p;
    word_t value;
    offset = int'(addr);
    p = (offset >> 2) & 15;
    value = 0;
    if (offset >= 'h100 && offset < 'h140) return m_way_mask[p];
    if (offset >= 'h140 && offset < 'h180) return m_quota[p];
    if (offset >= 'h200 && offset < 'h240) return word_t'(part_regs_occupancy[p]);
    if (offset >= 'h240 && offset < 'h280) return word_t'(part_regs_misses[p]);
    if (offset >= 'h280 && offset < 'h2C0) return word_t'(part_regs_selectors[p]);
    case (offset)
      'h000: value = 32'h5F1C_0100;
      'h004: value = (SetBits == 11) ? 32'h0640_100B : 32'h0640_1008;
      'h008: value = {29'd0, pred_srrip_force, m_commit_pending, maint_status.init_done};
      'h010: value = m_policy;
      'h014: value = m_part_group;
      'h018: value = m_pred_reset;
      'h01C: value = m_sampler;
      'h020: value = m_scrub;
      'h024: value = 32'(maint_status.sampler_key);
      'h028: begin
        value[15:0] = maint_status.disabled;
        for (int w = 0; w < 16; w++) if (maint_status.disabling[w]) value[19:16] = 4'(w);
        value[20] = maint_status.disabling != 0;
      end
      'h030: value = m_last_cmd;
      'h034: value = m_addr_lo;
      'h038: value = m_addr_hi;
      'h03C: value = m_arg;
      'h040:
      value = {
        26'd0,
        maint_status.wb_error,
        maint_status.refused,
        maint_status.pred_done,
        maint_status.pred_busy,
        maint_status.done,
        maint_status.busy
      };
      'h050: value = word_t'(e_status);
      'h054: value = m_irq_enable;
      'h058: begin
        value[0] = e_valid;
        value[1] = e_overflow;
        value[2] = e_multiple;
        value[7:4] = 4'(e_type);
        value[11:8] = e_way[3:0];
        if (e_type == 4) value[19:12] = e_detail[7:0];
        if (e_type inside {5, 6, 7}) value[21:20] = e_detail[1:0];
        if (e_type == 7) value[22] = e_detail[2];
        value[23] = e_dirty;
        value[24] = e_occ;
        if (e_type inside {9, 10}) value[27:25] = e_detail[2:0];
      end
      'h05C: value = e_addr_lo;
      'h060: value = e_addr_hi;
      'h064: value = e_set;
      'h068: value = e_id;
      'h070: value = word_t'(e_tag_count);
      'h074: value = word_t'(e_data_count);
      'h078: value = {sampler_regs_drops.train, sampler_regs_drops.access};
      default: value = 0;
    endcase
    return value;
  endfunction

  function automatic word_t lane_mask(logic [3:0] strobe);
    word_t mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = strobe[b] ? 8'hFF : 8'h00;
    return mask;
  endfunction

  function automatic word_t merge(word_t old_value, word_t data, logic [3:0] strobe, word_t fields);
    word_t mask;
    mask = lane_mask(strobe) & fields;
    return (old_value & ~mask) | (data & mask);
  endfunction

  function automatic bit legal_cmd(int code);
    return code >= 1 && code <= 13;
  endfunction

  function automatic cfg_t model_cfg();
    cfg_t value;
    for (int p = 0; p < Partitions; p++) begin
      value.way_mask[p]   = a_way_mask[p][15:0];
      value.quota_min[p]  = a_quota[p][15:0];
      value.quota_max[p]  = a_quota[p][31:16];
      value.part_group[p] = a_part_group[2*p+:2];
    end
    value.stash_partition = a_policy[7:4];
    value.stash_override = a_policy[8];
    value.policy_mode = a_policy[1:0];
    value.bypass_enable = a_policy[2];
    return value;
  endfunction

  // CHECKS
  int errors;
  int checks;
  int count_commit;
  int count_slverr;
  int count_accept;
  int count_refuse;
  int count_overflow;
  int count_record;
  int count_reads;
  int count_multi_record;

  task automatic check(string what, logic [127:0] got, logic [127:0] expected);
    checks++;
    if (got !== expected) begin
      errors++;
      if (errors < 20) $display("ERROR %0t %s: got %0h expected %0h", $time, what, got, expected);
    end
  endtask

  // STIMULUS
  typedef enum int {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_phase_e;

  apb_phase_e phase;
  int         transfers_left;
  int         ack_wait;
  int         event_rate;
  bit         burst;

  function automatic logic [11:0] random_addr();
    int pick;
    pick = $urandom_range(99);
    if (pick < 55) return 12'($urandom_range(29) * 4);
    if (pick < 75) return 12'('h100 + $urandom_range(31) * 4);
    if (pick < 90) return 12'('h200 + $urandom_range(47) * 4);
    return 12'($urandom_range(4095));
  endfunction

  task automatic drive_cycle();
    logic [11:0] addr;
    bit          multi;
    // APB
    case (phase)
      ApbIdle: begin
        apb_psel = 1'b0;
        apb_penable = 1'b0;
        if (transfers_left > 0 && $urandom_range(3) != 0) begin
          addr = random_addr();
          if (!CheckCeClear && (addr == 12'h070 || addr == 12'h074)) addr = 12'h06C;
          apb_psel   = 1'b1;
          apb_paddr  = addr;
          apb_pwrite = $urandom_range(1);
          apb_pwdata = $urandom();
          if ($urandom_range(3) == 0) apb_pwdata = 32'hFFFF_FFFF;
          apb_pstrb = ($urandom_range(2) == 0) ? 4'($urandom()) : 4'hF;
          apb_pprot = 3'($urandom());
          if ($urandom_range(9) == 0) begin
            apb_paddr  = 12'h058;
            apb_pwrite = 1'b1;
            apb_pwdata = 32'h1;
            apb_pstrb  = 4'h1;
          end
          phase = ApbSetup;
          transfers_left--;
        end
      end
      ApbSetup: begin
        apb_penable = 1'b1;
        phase = ApbAccess;
      end
      default: begin
        apb_penable = 1'b0;
        apb_psel = 1'b0;
        phase = ApbIdle;
        if (transfers_left > 0 && $urandom_range(1) == 0) begin
          apb_psel  = 1'b1;
          apb_paddr = random_addr();
          if (!CheckCeClear && (apb_paddr == 12'h070 || apb_paddr == 12'h074)) apb_paddr = 12'h06C;
          apb_pwrite = $urandom_range(1);
          apb_pwdata = $urandom();
          apb_pstrb = 4'($urandom());
          phase = ApbSetup;
          transfers_left--;
        end
      end
    endcase

    // pipe acknowledge after a random drain
    pipe_regs_commit_ack = 1'b0;
    if (regs_pipe_commit_req) begin
      if (ack_wait == 0) begin
        pipe_regs_commit_ack = 1'b1;
        ack_wait = $urandom_range(6);
      end else begin
        ack_wait--;
      end
    end

    // status inputs change now and then
    if ($urandom_range(40) == 0) begin
      maint_status = maint_status_t'({$urandom(), $urandom()});
      maint_status.disabling = 16'(1) << $urandom_range(15);
      if ($urandom_range(1)) maint_status.disabling = '0;
      if ($urandom_range(3) != 0) maint_status.init_done = 1'b1;
    end
    if ($urandom_range(30) == 0) pred_srrip_force = $urandom_range(1);
    if ($urandom_range(30) == 0) sampler_regs_drops = $urandom();
    if ($urandom_range(20) == 0) begin
      for (int p = 0; p < Partitions; p++) begin
        part_regs_occupancy[p] = 16'($urandom());
        part_regs_misses[p] = $urandom();
        part_regs_selectors[p] = 10'($urandom());
      end
    end

    // error events, now and then several in one cycle
    multi = event_rate != 0 && $urandom_range(49) == 0;
    for (int i = 0; i < ErrSources; i++) begin
      err_events[i] = err_event_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      err_events[i].valid = $urandom_range(999) < event_rate;
      if (multi && i < 3) err_events[i].valid = 1'b1;
      if (burst) begin
        err_events[i].valid = 1'b1;
        err_events[i].kind  = ($urandom_range(1) == 0) ? ERR_TAG_CE : ERR_DATA_CE;
      end
    end
  endtask

  // MODEL STEP
  task automatic model_step();
    bit           setup;
    bit           access;
    bit           do_write;
    int           offset;
    int           p;
    word_t        data;
    logic  [ 3:0] strobe;
    logic  [13:0] clear;
    bit           record_clear;
    bit           go;
    bit           ack;
    int           found;
    int           extra;
    logic  [13:0] seen;
    int           tag_step;
    int           data_step;
    word_t        old_policy;
    word_t        old_part_group;
    word_t        old_way_mask   [Partitions];
    word_t        old_quota      [Partitions];

    setup = apb_psel && !apb_penable;
    access = apb_psel && apb_penable && m_ready;
    do_write = access && apb_pwrite && !m_error;
    offset = int'(apb_paddr);
    p = (offset >> 2) & 15;
    data = apb_pwdata;
    strobe = apb_pstrb;
    clear = 0;
    record_clear = 0;
    go = 0;
    ack = pipe_regs_commit_ack;

    // expected pulses of this cycle
    begin
      bit cmd_valid;
      bit clear_done;
      bit clear_pred_done;
      bit clear_refused;
      bit clear_wb_error;
      bit force_clear;
      cmd_valid = do_write && offset == 'h030 && strobe[0];
      clear_done = do_write && offset == 'h040 && strobe[0] && data[1];
      clear_pred_done = do_write && offset == 'h040 && strobe[0] && data[3];
      clear_refused = do_write && offset == 'h040 && strobe[0] && data[4];
      clear_wb_error = do_write && offset == 'h040 && strobe[0] && data[5];
      force_clear = do_write && offset == 'h008 && strobe[0] && data[2];
      if (do_write && offset == 'h050) clear = 14'(lane_mask(strobe) & data & 32'h3FFE);
      record_clear = do_write && offset == 'h058 && strobe[0] && data[0];

      check("pready", 128'(apb_pready), 128'(m_ready));
      check("pslverr", 128'(apb_pslverr), 128'(m_ready && m_error));
      check("prdata", 128'(apb_prdata), 128'(m_ready ? m_rdata : 0));
      check("commit_req", 128'(regs_pipe_commit_req), 128'(m_commit_pending));
      checks++;
      if (regs_cfg !== model_cfg()) begin
        errors++;
        if (errors < 20) $display("ERROR %0t cfg differs from the committed model", $time);
      end
      check("cfg_live", 128'(regs_cfg_live), 128'({m_pred_reset[6:0], m_sampler, m_scrub}));
      check("cmd_valid", 128'(regs_maint_cmd.valid), 128'(cmd_valid));
      if (cmd_valid) begin
        check("cmd", 128'(regs_maint_cmd.cmd), 128'(data[3:0]));
        check("cmd_addr", 128'(regs_maint_cmd.addr), 128'({m_addr_hi[9:0], m_addr_lo}));
        check("cmd_set", 128'(regs_maint_cmd.set), 128'(m_arg & SetMask));
        check("cmd_way", 128'(regs_maint_cmd.way), 128'(m_arg[19:16]));
        check("cmd_group", 128'(regs_maint_cmd.group), 128'(m_arg[25:24]));
      end
      check("clears", 128'({
            regs_maint_cmd.clear_done,
            regs_maint_cmd.clear_pred_done,
            regs_maint_cmd.clear_refused,
            regs_maint_cmd.clear_wb_error
            }), 128'({clear_done, clear_pred_done, clear_refused, clear_wb_error}));
      check("force_clear", 128'(regs_pred_force_clear), 128'(force_clear));
      check("status_clear", 128'(regs_err_ctrl.status_clear), 128'(clear));
      check("record_clear", 128'(regs_err_ctrl.record_clear), 128'(record_clear));
      check("irq_enable", 128'(regs_err_ctrl.irq_enable), 128'(m_irq_enable[13:0]));
      check("irq", 128'(slice_irq), 128'(e_irq));

      if (cmd_valid) begin
        int code;
        bit pred_class;
        code = int'(data[3:0]);
        pred_class = code == 12 || code == 13;
        if (maint_status.init_done && legal_cmd(
                code
            ) && !(pred_class ? maint_status.pred_busy : maint_status.busy)) begin
          m_last_cmd = word_t'(code);
          count_accept++;
        end else begin
          count_refuse++;
        end
      end
    end

    // APB phase registers
    if (setup) begin
      m_ready = 1;
      m_error = model_access(apb_paddr) == 0 || (apb_pwrite && model_access(apb_paddr) == 1);
      m_rdata = (apb_pwrite || m_error) ? 0 : model_read(apb_paddr);
      if (m_error) count_slverr++;
      if (!apb_pwrite && !m_error) count_reads++;
    end else begin
      m_ready = 0;
      m_error = 0;
      m_rdata = 0;
    end

    // error model, with last cycle's events and this cycle's clears and enable
    seen = 0;
    found = -1;
    extra = 0;
    tag_step = 0;
    data_step = 0;
    for (int i = 0; i < ErrSources; i++) begin
      int kind;
      kind = int'(e_events[i].kind);
      if (!e_events[i].valid) continue;
      if (kind >= 1 && kind <= 13) seen[kind] = 1'b1;
      if (kind inside {1, 2}) tag_step += int'(e_events[i].ce_count);
      if (kind inside {3, 4}) data_step += int'(e_events[i].ce_count);
      if (kind == 2 || (kind >= 4 && kind <= 13)) begin
        if (found < 0) found = i;
        else extra = 1;
      end
    end
    if (tag_step != 0) seen[1] = 1'b1;
    if (data_step != 0) seen[3] = 1'b1;
    e_status = (e_status & ~clear) | seen;
    e_status[0] = 1'b0;
    if (record_clear) begin
      e_valid = 0;
      e_overflow = 0;
      e_multiple = 0;
      e_type = 0;
      e_addr_lo = 0;
      e_addr_hi = 0;
      e_set = 0;
      e_way = 0;
      e_id = 0;
      e_detail = 0;
      e_dirty = 0;
      e_occ = 0;
    end
    if (found >= 0) begin
      if (!e_valid) begin
        err_event_t ev;
        int kind;
        ev = e_events[found];
        kind = int'(ev.kind);
        e_valid = 1;
        e_overflow = extra;
        if (extra) count_multi_record++;
        e_type = kind;
        e_addr_lo = 0;
        e_addr_hi = 0;
        e_set = 0;
        e_way = 0;
        e_id = 0;
        e_detail = 0;
        e_dirty = 0;
        e_occ = 0;
        e_multiple = (kind inside {2, 4}) ? ev.multiple : 1'b0;
        if (kind inside {4, 5, 6, 9, 10}) begin
          e_addr_lo = ev.addr[31:0];
          e_addr_hi = word_t'(ev.addr[41:32]);
        end
        if (kind inside {2, 4, 8}) e_set = word_t'(ev.set);
        if (kind inside {2, 4}) e_way = word_t'(ev.way);
        if (kind inside {5, 6, 7, 9, 10, 11, 12}) e_id = word_t'(ev.id);
        if (kind inside {4, 5, 6, 7, 9, 10}) e_detail = word_t'(ev.detail);
        if (kind == 2) begin
          e_dirty = ev.dirty_loss;
          e_occ   = ev.occ_suspect;
        end
        count_record++;
      end else begin
        e_overflow = 1;
        count_overflow++;
      end
    end
    if (do_write && offset == 'h070 && strobe != 0) e_tag_count = 0;
    if (do_write && offset == 'h074 && strobe != 0) e_data_count = 0;
    e_tag_count = (e_tag_count + tag_step > 'hFFFF) ? 'hFFFF : e_tag_count + tag_step;
    e_data_count = (e_data_count + data_step > 'hFFFF) ? 'hFFFF : e_data_count + data_step;
    e_irq = (e_status & m_irq_enable[13:0]) != 0;
    e_events = err_events;

    // commit copies the shadow as it was before this cycle's write
    old_policy = m_policy;
    old_part_group = m_part_group;
    old_way_mask = m_way_mask;
    old_quota = m_quota;

    // register writes
    if (do_write) begin
      if (offset >= 'h100 && offset < 'h140)
        m_way_mask[p] = merge(m_way_mask[p], data, strobe, 32'hFFFF);
      if (offset >= 'h140 && offset < 'h180)
        m_quota[p] = merge(m_quota[p], data, strobe, 32'hFFFF_FFFF);
      case (offset)
        'h00C:   go = strobe[0] && data[0];
        'h010:   m_policy = merge(m_policy, data, strobe, 32'h0000_01F7);
        'h014:   m_part_group = merge(m_part_group, data, strobe, 32'hFFFF_FFFF);
        'h018:   m_pred_reset = merge(m_pred_reset, data, strobe, 32'h7F);
        'h01C:   m_sampler = merge(m_sampler, data, strobe, 32'hFFFF_FFFF);
        'h020:   m_scrub = merge(m_scrub, data, strobe, 32'hFFFF_FFFF);
        'h034:   m_addr_lo = merge(m_addr_lo, data, strobe, 32'hFFFF_FFFF);
        'h038:   m_addr_hi = merge(m_addr_hi, data, strobe, 32'h3FF);
        'h03C:   m_arg = merge(m_arg, data, strobe, ArgMask);
        'h054:   m_irq_enable = merge(m_irq_enable, data, strobe, 32'h3FFE);
        default: ;
      endcase
    end
    if (ack) begin
      a_policy = old_policy;
      a_part_group = old_part_group;
      a_way_mask = old_way_mask;
      a_quota = old_quota;
      count_commit++;
    end
    m_commit_pending = (m_commit_pending && !ack) || go;
  endtask

  // RUN
  initial begin
    void'($urandom(Seed));
    errors = 0;
    checks = 0;
    count_commit = 0;
    count_slverr = 0;
    count_accept = 0;
    count_refuse = 0;
    count_overflow = 0;
    count_record = 0;
    count_reads = 0;
    count_multi_record = 0;
    rst_n = 1'b0;
    apb_psel = 0;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = 0;
    apb_pwdata = 0;
    apb_pstrb = 0;
    apb_pprot = 0;
    pipe_regs_commit_ack = 0;
    maint_status = '0;
    pred_srrip_force = 0;
    sampler_regs_drops = '0;
    part_regs_occupancy = '0;
    part_regs_misses = '0;
    part_regs_selectors = '0;
    err_events = '0;
    phase = ApbIdle;
    ack_wait = 2;
    event_rate = 0;
    burst = 0;
    model_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // reset values first, with no events, then random traffic and error events
    transfers_left = 400;
    while (transfers_left > 0 || phase != ApbIdle) begin
      @(posedge clk);
      #1 drive_cycle();
      #1 model_step();
    end
    event_rate = 15;
    transfers_left = Transfers;
    while (transfers_left > 0 || phase != ApbIdle) begin
      @(posedge clk);
      #1 drive_cycle();
      #1 model_step();
    end

    // saturate the correctable counters
    burst = 1;
    transfers_left = 200;
    repeat (6000) begin
      @(posedge clk);
      #1 drive_cycle();
      #1 model_step();
    end
    burst = 0;
    event_rate = 0;
    transfers_left = 200;
    while (transfers_left > 0 || phase != ApbIdle) begin
      @(posedge clk);
      #1 drive_cycle();
      #1 model_step();
    end
    // the clear variant may have cleared the counter in the last transfers
    if (!CheckCeClear) check("tag counter saturated", 128'(e_tag_count), 128'('hFFFF));

    $display(
        "regs: %0d checks, %0d reads, %0d commits, %0d slverr, %0d commands taken, %0d refused",
        checks, count_reads, count_commit, count_slverr, count_accept, count_refuse);
    $display("regs: %0d records, %0d overflow events, %0d records taken with overflow",
             count_record, count_overflow, count_multi_record);
    // activity floors scale with the run length
    if (errors == 0 && count_commit > Transfers / 600 && count_slverr > Transfers / 300 &&
        count_accept > Transfers / 3000 && count_overflow > 10 && count_multi_record > 10) begin
      $display("PASS tb_sfl_regs (CheckCeClear=%0d)", CheckCeClear);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sfl_regs: %0d errors", errors);
    end
  end

endmodule
