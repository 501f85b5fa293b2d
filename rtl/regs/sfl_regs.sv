// APB4 register file with shadow and active configuration and the commit handshake.
module sfl_regs
  import sfl_pkg::*;
#(
    parameter int unsigned AxiIdBits = AxiIdBitsDefault
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // APB4
    input  logic                                               apb_psel,
    input  logic                                               apb_penable,
    input  logic                                               apb_pwrite,
    input  logic           [          11:0]                    apb_paddr,
    input  logic           [          31:0]                    apb_pwdata,
    input  logic           [           3:0]                    apb_pstrb,
    // Protection is not checked, every access is served alike.
    // verilator lint_off UNUSEDSIGNAL
    input  logic           [           2:0]                    apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [          31:0]                    apb_prdata,
    output logic                                               apb_pready,
    output logic                                               apb_pslverr,
    // CONFIGURATION
    output cfg_t                                               regs_cfg,
    output cfg_live_t                                          regs_cfg_live,
    output logic                                               regs_pipe_commit_req,
    input  logic                                               pipe_regs_commit_ack,
    // MAINTENANCE
    output maint_cmd_t                                         regs_maint_cmd,
    input  maint_status_t                                      maint_status,
    // COUNTERS
    input  occupancy_t     [Partitions-1:0]                    part_regs_occupancy,
    input  logic           [Partitions-1:0][MissCountBits-1:0] part_regs_misses,
    input  logic           [Partitions-1:0][ SelectorBits-1:0] part_regs_selectors,
    // PREDICTOR AND SAMPLER
    input  logic                                               pred_srrip_force,
    output logic                                               regs_pred_force_clear,
    input  sampler_drops_t                                     sampler_regs_drops,
    // ERRORS
    input  err_status_t                                        err_regs_status,
    output err_ctrl_t                                          regs_err_ctrl
);

  typedef logic [31:0] word_t;

  // REGISTER MAP
  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegParams,
    RegStatus,
    RegCommit,
    RegPolicy,
    RegPartGroup,
    RegPredReset,
    RegSamplerInterval,
    RegScrubInterval,
    RegSamplerKey,
    RegWayStatus,
    RegMaintCmd,
    RegMaintAddrLo,
    RegMaintAddrHi,
    RegMaintArg,
    RegMaintStatus,
    RegErrStatus,
    RegIrqEnable,
    RegErrInfo,
    RegErrAddrLo,
    RegErrAddrHi,
    RegErrSet,
    RegErrId,
    RegCeTagCount,
    RegCeDataCount,
    RegSamplerDrops,
    RegWayMask,
    RegQuota,
    RegOccupancy,
    RegMissCount,
    RegDuelSel
  } reg_e;

  localparam word_t IdValue = 32'h5F1C_0100;
  localparam word_t ParamsValue = {4'd0, 4'(AxiIdBits), 8'(Mshrs), 8'(Ways), 8'(SetBits)};
  localparam logic [ErrKinds-1:0] IrqEnableReset = 14'h3FF4;
  // A signature with no history is taken as no reuse, so its reads bypass
  // and a new stream cannot push out a resident working set while the
  // predictor learns.
  localparam reuse_t PredResetDefault = reuse_t'(96);
  localparam logic [ErrKinds-1:0] ErrKindMask = ~ErrKinds'(1);
  localparam int unsigned AddrLoBits = 32;
  localparam int unsigned AddrHiBits = LineAddrBits - AddrLoBits;

  typedef struct packed {
    reg_e  name;
    part_t part;
    logic  writable;
  } decode_t;

  typedef struct packed {
    logic ready;  // access phase of a transfer
    logic error;
    decode_t decode;
    word_t rdata;
  } apb_t;

  typedef struct packed {
    logic [ErrKinds-1:0] irq_enable;
    line_addr_t          maint_addr;
    set_t                maint_set;
    way_t                maint_way;
    group_t              maint_group;
  } control_t;

  typedef struct packed {
    logic       commit_pending;
    maint_cmd_e last_cmd;
  } command_t;

  function automatic cfg_t cfg_reset();
    cfg_t value;
    for (int p = 0; p < Partitions; p++) begin
      value.way_mask[p]   = '1;
      value.quota_min[p]  = '0;
      value.quota_max[p]  = '1;
      value.part_group[p] = group_t'(p);
    end
    value.stash_partition = part_t'(Partitions - 1);
    value.stash_override = 1'b0;
    value.policy_mode = PolicyDuel;
    value.bypass_enable = 1'b1;
    return value;
  endfunction

  function automatic decode_t decode(logic [11:0] addr);
    decode_t result;
    result = '{name: RegNone, part: addr[5:2], writable: 1'b0};
    if (addr[1:0] == 2'b00) begin
      if (addr[11:8] == 4'h0) begin
        case (addr[7:2])
          6'h00:   result.name = RegId;
          6'h01:   result.name = RegParams;
          6'h02:   result.name = RegStatus;
          6'h03:   result.name = RegCommit;
          6'h04:   result.name = RegPolicy;
          6'h05:   result.name = RegPartGroup;
          6'h06:   result.name = RegPredReset;
          6'h07:   result.name = RegSamplerInterval;
          6'h08:   result.name = RegScrubInterval;
          6'h09:   result.name = RegSamplerKey;
          6'h0A:   result.name = RegWayStatus;
          6'h0C:   result.name = RegMaintCmd;
          6'h0D:   result.name = RegMaintAddrLo;
          6'h0E:   result.name = RegMaintAddrHi;
          6'h0F:   result.name = RegMaintArg;
          6'h10:   result.name = RegMaintStatus;
          6'h14:   result.name = RegErrStatus;
          6'h15:   result.name = RegIrqEnable;
          6'h16:   result.name = RegErrInfo;
          6'h17:   result.name = RegErrAddrLo;
          6'h18:   result.name = RegErrAddrHi;
          6'h19:   result.name = RegErrSet;
          6'h1A:   result.name = RegErrId;
          6'h1C:   result.name = RegCeTagCount;
          6'h1D:   result.name = RegCeDataCount;
          6'h1E:   result.name = RegSamplerDrops;
          default: result.name = RegNone;
        endcase
      end else if (addr[11:8] == 4'h1) begin
        case (addr[7:6])
          2'b00:   result.name = RegWayMask;
          2'b01:   result.name = RegQuota;
          default: result.name = RegNone;
        endcase
      end else if (addr[11:8] == 4'h2) begin
        case (addr[7:6])
          2'b00:   result.name = RegOccupancy;
          2'b01:   result.name = RegMissCount;
          2'b10:   result.name = RegDuelSel;
          default: result.name = RegNone;
        endcase
      end
    end
    case (result.name)
      RegNone, RegId, RegParams, RegSamplerKey, RegWayStatus, RegErrAddrLo, RegErrAddrHi,
          RegErrSet, RegErrId, RegSamplerDrops, RegOccupancy, RegMissCount, RegDuelSel:
      result.writable = 1'b0;
      default: result.writable = 1'b1;
    endcase
    return result;
  endfunction

  function automatic word_t lanes(word_t old_value, word_t data, logic [3:0] strobe);
    word_t value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = strobe[b] ? data[8*b+:8] : old_value[8*b+:8];
    return value;
  endfunction

  function automatic logic command_legal(maint_cmd_e cmd);
    return cmd inside {MCMD_CLEAN_ADDR, MCMD_INVAL_ADDR, MCMD_CLEAN_INVAL_ADDR,
                       MCMD_CLEAN_SET_WAY, MCMD_INVAL_SET_WAY, MCMD_CLEAN_INVAL_SET_WAY,
                       MCMD_CLEAN_ALL, MCMD_INVAL_ALL, MCMD_CLEAN_INVAL_ALL, MCMD_WAY_DISABLE,
                       MCMD_WAY_ENABLE, MCMD_PRED_FLUSH, MCMD_SAMPLER_ROTATE};
  endfunction

  function automatic logic command_pred(maint_cmd_e cmd);
    return cmd == MCMD_PRED_FLUSH || cmd == MCMD_SAMPLER_ROTATE;
  endfunction

  apb_t      apb_q;
  apb_t      apb_d;
  logic      apb_en;
  cfg_t      shadow_q;
  cfg_t      shadow_d;
  logic      shadow_en;
  cfg_t      active_q;
  logic      active_en;
  cfg_live_t live_q;
  cfg_live_t live_d;
  logic      live_en;
  control_t  control_q;
  control_t  control_d;
  logic      control_en;
  command_t  command_q;
  command_t  command_d;
  logic      command_en;

  // APB PHASES
  // The setup phase registers the decode and the read data, so the access phase is wait-free.
  logic      apb_setup;
  logic      apb_access;
  logic      apb_write;
  decode_t   setup_decode;
  word_t     read_value;

  // An access phase met without its setup phase is taken as the setup. This is a transfer set up in the
  // last cycle of reset, which would otherwise wait for PREADY forever, and it ends after one wait state.
  assign apb_setup = apb_psel && (!apb_penable || !apb_q.ready);
  assign apb_access = apb_psel && apb_penable && apb_q.ready;
  assign apb_write = apb_access && apb_pwrite && !apb_q.error;
  assign setup_decode = decode(apb_paddr);

  // READ DATA
  always_comb begin
    err_record_t record;
    logic        axi_kind;
    logic        mesh_kind;
    part_t       part;
    record = err_regs_status.record;
    axi_kind = record.kind inside {ERR_AXI_READ, ERR_AXI_WRITE, ERR_AXI_STRAY};
    mesh_kind = record.kind inside {ERR_MESH_OPCODE, ERR_MESH_REQ_CREDIT};
    part = setup_decode.part;
    read_value = '0;
    case (setup_decode.name)
      RegId: read_value = IdValue;
      RegParams: read_value = ParamsValue;
      RegStatus: begin
        read_value[0] = maint_status.init_done;
        read_value[1] = command_q.commit_pending;
        read_value[2] = pred_srrip_force;
      end
      RegPolicy: begin
        read_value[1:0] = shadow_q.policy_mode;
        read_value[2]   = shadow_q.bypass_enable;
        read_value[7:4] = shadow_q.stash_partition;
        read_value[8]   = shadow_q.stash_override;
      end
      RegPartGroup: read_value = shadow_q.part_group;
      RegPredReset: read_value[ReuseBits-1:0] = live_q.predictor_reset;
      RegSamplerInterval: read_value = live_q.sampler_interval;
      RegScrubInterval: read_value = live_q.scrub_interval;
      RegWayStatus: begin
        read_value[15:0] = maint_status.disabled;
        for (int w = Ways - 1; w >= 0; w--) begin
          if (maint_status.disabling[w]) read_value[19:16] = 4'(w);
        end
        read_value[20] = maint_status.disabling != '0;
      end
      RegMaintCmd: read_value[3:0] = command_q.last_cmd;
      RegMaintAddrLo: read_value = control_q.maint_addr[AddrLoBits-1:0];
      RegMaintAddrHi: read_value[AddrHiBits-1:0] = control_q.maint_addr[LineAddrBits-1:AddrLoBits];
      RegMaintArg: begin
        read_value[SetBits-1:0] = control_q.maint_set;
        read_value[19:16] = control_q.maint_way;
        read_value[25:24] = control_q.maint_group;
      end
      RegMaintStatus: begin
        read_value[0] = maint_status.busy;
        read_value[1] = maint_status.done;
        read_value[2] = maint_status.pred_busy;
        read_value[3] = maint_status.pred_done;
        read_value[4] = maint_status.refused;
        read_value[5] = maint_status.wb_error;
      end
      RegErrStatus: read_value[ErrKinds-1:0] = err_regs_status.status & ErrKindMask;
      RegIrqEnable: read_value[ErrKinds-1:0] = control_q.irq_enable;
      RegErrInfo: begin
        read_value[0] = record.valid;
        read_value[1] = record.overflow;
        read_value[2] = record.multiple;
        read_value[7:4] = record.kind;
        read_value[11:8] = record.way;
        read_value[19:12] = (record.kind == ERR_DATA_UE) ? record.detail : '0;
        read_value[21:20] = axi_kind ? record.detail[1:0] : '0;
        read_value[22] = (record.kind == ERR_AXI_STRAY) && record.detail[2];
        read_value[23] = record.dirty_loss;
        read_value[24] = record.occ_suspect;
        read_value[27:25] = mesh_kind ? record.detail[2:0] : '0;
      end
      RegErrAddrLo: read_value = record.addr[AddrLoBits-1:0];
      RegErrAddrHi: read_value[AddrHiBits-1:0] = record.addr[LineAddrBits-1:AddrLoBits];
      RegErrSet: read_value[ErrIndexBits-1:0] = record.set;
      RegErrId: read_value[TxnIdBits-1:0] = record.id;
      RegSamplerKey: read_value[SetBits-7:0] = maint_status.sampler_key;
      RegCeTagCount: read_value[15:0] = err_regs_status.tag_ce_count;
      RegCeDataCount: read_value[15:0] = err_regs_status.data_ce_count;
      RegSamplerDrops: read_value = {sampler_regs_drops.train, sampler_regs_drops.access};
      RegWayMask: read_value[Ways-1:0] = shadow_q.way_mask[part];
      RegQuota: read_value = {shadow_q.quota_max[part], shadow_q.quota_min[part]};
      RegOccupancy: read_value[OccupancyBits-1:0] = part_regs_occupancy[part];
      RegMissCount: read_value = part_regs_misses[part];
      RegDuelSel: read_value[SelectorBits-1:0] = part_regs_selectors[part];
      default: read_value = '0;
    endcase
  end

  // APB STATE
  always_comb begin
    apb_d = '0;
    if (apb_setup) begin
      apb_d.ready  = 1'b1;
      apb_d.decode = setup_decode;
      apb_d.error  = (setup_decode.name == RegNone) || (apb_pwrite && !setup_decode.writable);
      apb_d.rdata  = (apb_pwrite || apb_d.error) ? '0 : read_value;
    end
  end

  assign apb_en = apb_setup || apb_q.ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apb_q <= '0;
    else if (apb_en) apb_q <= apb_d;
  end

  assign apb_pready  = apb_q.ready;
  assign apb_pslverr = apb_q.error;
  assign apb_prdata  = apb_q.rdata;

  // WRITE STROBES PER REGISTER
  logic  write_policy;
  logic  write_part_group;
  logic  write_way_mask;
  logic  write_quota;
  logic  write_pred_reset;
  logic  write_sampler;
  logic  write_scrub;
  logic  write_maint_addr_lo;
  logic  write_maint_addr_hi;
  logic  write_maint_arg;
  logic  write_irq_enable;
  logic  write_commit;
  logic  write_maint_cmd;
  part_t write_part;

  always_comb begin
    reg_e name;
    name = apb_q.decode.name;
    write_part = apb_q.decode.part;
    write_policy = apb_write && name == RegPolicy;
    write_part_group = apb_write && name == RegPartGroup;
    write_way_mask = apb_write && name == RegWayMask;
    write_quota = apb_write && name == RegQuota;
    write_pred_reset = apb_write && name == RegPredReset;
    write_sampler = apb_write && name == RegSamplerInterval;
    write_scrub = apb_write && name == RegScrubInterval;
    write_maint_addr_lo = apb_write && name == RegMaintAddrLo;
    write_maint_addr_hi = apb_write && name == RegMaintAddrHi;
    write_maint_arg = apb_write && name == RegMaintArg;
    write_irq_enable = apb_write && name == RegIrqEnable;
    write_commit = apb_write && name == RegCommit && apb_pstrb[0] && apb_pwdata[0];
    write_maint_cmd = apb_write && name == RegMaintCmd && apb_pstrb[0];
  end

  // SHADOW CONFIGURATION
  always_comb begin
    word_t value;
    value = '0;
    shadow_d = shadow_q;
    if (write_policy) begin
      value = lanes(
        {
          23'd0,
          shadow_q.stash_override,
          shadow_q.stash_partition,
          1'b0,
          shadow_q.bypass_enable,
          shadow_q.policy_mode
        },
        apb_pwdata,
        apb_pstrb
      );
      shadow_d.policy_mode = value[1:0];
      shadow_d.bypass_enable = value[2];
      shadow_d.stash_partition = value[7:4];
      shadow_d.stash_override = value[8];
    end
    if (write_part_group) shadow_d.part_group = lanes(shadow_q.part_group, apb_pwdata, apb_pstrb);
    if (write_way_mask) begin
      value = lanes({16'd0, shadow_q.way_mask[write_part]}, apb_pwdata, apb_pstrb);
      shadow_d.way_mask[write_part] = value[Ways-1:0];
    end
    if (write_quota) begin
      value = lanes({shadow_q.quota_max[write_part], shadow_q.quota_min[write_part]}, apb_pwdata,
                    apb_pstrb);
      shadow_d.quota_min[write_part] = value[15:0];
      shadow_d.quota_max[write_part] = value[31:16];
    end
  end

  assign shadow_en = write_policy || write_part_group || write_way_mask || write_quota;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_q <= cfg_reset();
    else if (shadow_en) shadow_q <= shadow_d;
  end

  // ACTIVE CONFIGURATION
  // The pipe acknowledges with its stages empty, so the whole shadow moves over in that cycle.
  assign active_en = pipe_regs_commit_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= cfg_reset();
    else if (active_en) active_q <= shadow_q;
  end

  assign regs_cfg = active_q;

  // LIVE CONFIGURATION
  always_comb begin
    // Bits of the written word above the reset value are reserved.
    // verilator lint_off UNUSEDSIGNAL
    word_t value;
    // verilator lint_on UNUSEDSIGNAL
    value  = '0;
    live_d = live_q;
    if (write_pred_reset) begin
      value = lanes(32'(live_q.predictor_reset), apb_pwdata, apb_pstrb);
      live_d.predictor_reset = value[ReuseBits-1:0];
    end
    if (write_sampler)
      live_d.sampler_interval = lanes(live_q.sampler_interval, apb_pwdata, apb_pstrb);
    if (write_scrub) live_d.scrub_interval = lanes(live_q.scrub_interval, apb_pwdata, apb_pstrb);
  end

  assign live_en = write_pred_reset || write_sampler || write_scrub;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '{predictor_reset: PredResetDefault, sampler_interval: '0, scrub_interval: '0};
    end else if (live_en) begin
      live_q <= live_d;
    end
  end

  assign regs_cfg_live = live_q;

  // MAINTENANCE ARGUMENTS AND INTERRUPT ENABLE
  always_comb begin
    // Reserved bits of the written words are not stored.
    // verilator lint_off UNUSEDSIGNAL
    word_t value;
    // verilator lint_on UNUSEDSIGNAL
    value = '0;
    control_d = control_q;
    if (write_maint_addr_lo) begin
      control_d.maint_addr[AddrLoBits-1:0] =
          lanes(control_q.maint_addr[AddrLoBits-1:0], apb_pwdata, apb_pstrb);
    end
    if (write_maint_addr_hi) begin
      value = lanes(32'(control_q.maint_addr[LineAddrBits-1:AddrLoBits]), apb_pwdata, apb_pstrb);
      control_d.maint_addr[LineAddrBits-1:AddrLoBits] = value[AddrHiBits-1:0];
    end
    if (write_maint_arg) begin
      value = lanes(
        {
          6'd0, control_q.maint_group, 4'd0, control_q.maint_way, 16'(control_q.maint_set)
        },
        apb_pwdata,
        apb_pstrb
      );
      control_d.maint_set = value[SetBits-1:0];
      control_d.maint_way = value[19:16];
      control_d.maint_group = value[25:24];
    end
    if (write_irq_enable) begin
      value = lanes(32'(control_q.irq_enable), apb_pwdata, apb_pstrb);
      control_d.irq_enable = value[ErrKinds-1:0] & ErrKindMask;
    end
  end

  assign control_en = write_maint_addr_lo || write_maint_addr_hi || write_maint_arg ||
      write_irq_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) control_q <= '{irq_enable: IrqEnableReset, default: '0};
    else if (control_en) control_q <= control_d;
  end

  // MAINTENANCE COMMAND
  // The command reaches the engine in the access cycle, so a status read right after the write
  // already shows it taken or refused.
  always_comb begin
    regs_maint_cmd = '0;
    regs_maint_cmd.valid = write_maint_cmd;
    regs_maint_cmd.cmd = maint_cmd_e'(apb_pwdata[3:0]);
    regs_maint_cmd.addr = control_q.maint_addr;
    regs_maint_cmd.set = control_q.maint_set;
    regs_maint_cmd.way = control_q.maint_way;
    regs_maint_cmd.group = control_q.maint_group;
    if (apb_write && apb_q.decode.name == RegMaintStatus && apb_pstrb[0]) begin
      regs_maint_cmd.clear_done = apb_pwdata[1];
      regs_maint_cmd.clear_pred_done = apb_pwdata[3];
      regs_maint_cmd.clear_refused = apb_pwdata[4];
      regs_maint_cmd.clear_wb_error = apb_pwdata[5];
    end
  end

  // The engine takes a command on the same rule, from the same status flops.
  logic command_accept;

  always_comb begin
    maint_cmd_e cmd;
    cmd = regs_maint_cmd.cmd;
    command_accept = write_maint_cmd && maint_status.init_done && command_legal(cmd) &&
        !(command_pred(cmd) ? maint_status.pred_busy : maint_status.busy);
  end

  // COMMIT
  // A commit written while one is pending merges into it. One written in the acknowledge cycle
  // starts a new commit, because a shadow write of that cycle may have missed the copy.
  always_comb begin
    command_d = command_q;
    command_d.commit_pending = (command_q.commit_pending && !pipe_regs_commit_ack) || write_commit;
    if (command_accept) command_d.last_cmd = regs_maint_cmd.cmd;
  end

  assign command_en = write_commit || pipe_regs_commit_ack || command_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command_q <= '{commit_pending: 1'b0, last_cmd: maint_cmd_e'(4'h0)};
    else if (command_en) command_q <= command_d;
  end

  assign regs_pipe_commit_req = command_q.commit_pending;

  // CLEAR PULSES
  always_comb begin
    reg_e  name;
    // Only the error kinds' bits of the write-one-to-clear word are used.
    // verilator lint_off UNUSEDSIGNAL
    word_t cleared;
    // verilator lint_on UNUSEDSIGNAL
    name = apb_q.decode.name;
    regs_err_ctrl = '0;
    regs_err_ctrl.irq_enable = control_q.irq_enable;
    cleared = lanes('0, apb_pwdata, apb_pstrb);
    if (apb_write && name == RegErrStatus) begin
      regs_err_ctrl.status_clear = cleared[ErrKinds-1:0] & ErrKindMask;
    end
    regs_err_ctrl.record_clear  = apb_write && name == RegErrInfo && apb_pstrb[0] && apb_pwdata[0];
    regs_err_ctrl.tag_ce_clear  = apb_write && name == RegCeTagCount && apb_pstrb != '0;
    regs_err_ctrl.data_ce_clear = apb_write && name == RegCeDataCount && apb_pstrb != '0;
  end

  assign regs_pred_force_clear = apb_write && apb_q.decode.name == RegStatus && apb_pstrb[0] &&
      apb_pwdata[2];

endmodule
