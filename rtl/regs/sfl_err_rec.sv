// Sticky error status, first-error record, correctable-error counters and the interrupt.
module sfl_err_rec
  import sfl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  err_event_t  [ErrSources-1:0] err_events,
    output err_status_t                  err_regs_status,
    input  err_ctrl_t                    regs_err_ctrl,
    output logic                         slice_irq
);

  localparam int unsigned CountBits = 16;
  localparam int unsigned StepBits = $clog2(ErrSources * ((1 << CeCountBits) - 1) + 1);

  typedef logic [CountBits-1:0] count_t;
  typedef logic [StepBits-1:0] step_t;

  typedef struct packed {
    logic addr;
    logic set;
    logic way;
    logic id;
    logic detail;
    logic tag_flags;
    logic multiple;
  } field_use_t;

  typedef struct packed {
    logic [ErrKinds-1:0] status;
    err_record_t         record;
    count_t              tag_ce_count;
    count_t              data_ce_count;
    logic                irq;
  } state_t;

  // Fields each recorded kind keeps, the rest read as zero.
  function automatic field_use_t field_use(err_kind_e kind);
    field_use_t use_fields;
    use_fields = '0;
    case (kind)
      ERR_TAG_UE: begin
        use_fields.set = 1'b1;
        use_fields.way = 1'b1;
        use_fields.tag_flags = 1'b1;
        use_fields.multiple = 1'b1;
      end
      ERR_DATA_UE: begin
        use_fields.addr = 1'b1;
        use_fields.set = 1'b1;
        use_fields.way = 1'b1;
        use_fields.detail = 1'b1;
        use_fields.multiple = 1'b1;
      end
      ERR_AXI_READ, ERR_AXI_WRITE, ERR_MESH_OPCODE, ERR_MESH_REQ_CREDIT: begin
        use_fields.addr = 1'b1;
        use_fields.id = 1'b1;
        use_fields.detail = 1'b1;
      end
      ERR_AXI_STRAY: begin
        use_fields.id = 1'b1;
        use_fields.detail = 1'b1;
      end
      ERR_PRED_ECC: use_fields.set = 1'b1;
      ERR_MESH_WDATA, ERR_MESH_ID: use_fields.id = 1'b1;
      default: use_fields = '0;
    endcase
    return use_fields;
  endfunction

  function automatic logic is_recorded(err_kind_e kind);
    return kind != ERR_NONE && kind != ERR_TAG_CE && kind != ERR_DATA_CE && int'(kind) < ErrKinds;
  endfunction

  // The event's valid bit and correctable count have no place in the record.
  // verilator lint_off UNUSEDSIGNAL
  function automatic err_record_t make_record(err_event_t source);
    field_use_t  use_fields;
    err_record_t record;
    use_fields = field_use(source.kind);
    record = '0;
    record.valid = 1'b1;
    record.kind = source.kind;
    if (use_fields.addr) record.addr = source.addr;
    if (use_fields.set) record.set = source.set;
    if (use_fields.way) record.way = source.way;
    if (use_fields.id) record.id = source.id;
    if (use_fields.detail) record.detail = source.detail;
    if (use_fields.tag_flags) begin
      record.dirty_loss  = source.dirty_loss;
      record.occ_suspect = source.occ_suspect;
    end
    if (use_fields.multiple) record.multiple = source.multiple;
    return record;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic is_tag_kind(err_kind_e kind);
    return kind == ERR_TAG_CE || kind == ERR_TAG_UE;
  endfunction

  function automatic logic is_data_kind(err_kind_e kind);
    return kind == ERR_DATA_CE || kind == ERR_DATA_UE;
  endfunction

  // Adder tree of the per-source counts, three levels deep for eight sources
  function automatic step_t sum_counts(ce_count_t [ErrSources-1:0] parts);
    step_t sums[ErrSources];
    int    width;
    for (int i = 0; i < ErrSources; i++) sums[i] = step_t'(parts[i]);
    width = ErrSources;
    while (width > 1) begin
      for (int i = 0; i < width / 2; i++) sums[i] = sums[2*i] + sums[2*i+1];
      if (width % 2 == 1) sums[width/2] = sums[width-1];
      width = (width + 1) / 2;
    end
    return sums[0];
  endfunction

  function automatic count_t saturating_add(count_t count, step_t step);
    logic [CountBits:0] sum;
    sum = {1'b0, count} + (CountBits + 1)'(step);
    return sum[CountBits] ? '1 : sum[CountBits-1:0];
  endfunction

  state_t                      state_q;
  state_t                      state_d;
  logic                        state_en;

  // INPUT REGISTER
  // Events are registered before any decode, because several sources drive them late
  // in the cycle. Status, record, counters and interrupt therefore change two cycles after
  // a source drives an event. A source's register loads while its input or its copy is valid.
  err_event_t [ErrSources-1:0] events_q;
  logic       [ErrSources-1:0] events_en;

  for (genvar i = 0; i < ErrSources; i++) begin : g_event
    assign events_en[i] = err_events[i].valid || events_q[i].valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) events_q[i] <= '0;
      else if (events_en[i]) events_q[i] <= err_events[i];
    end
  end

  // EVENT DECODE
  logic        [  ErrKinds-1:0] kind_seen;
  logic        [ErrSources-1:0] recorded;
  logic                         tag_ce_valid;
  logic                         data_ce_valid;
  ce_count_t   [ErrSources-1:0] tag_ce_parts;
  ce_count_t   [ErrSources-1:0] data_ce_parts;
  step_t                        tag_ce_step;
  step_t                        data_ce_step;
  logic                         record_free;
  logic                         record_take;
  logic                         record_extra;
  err_record_t                  record_new;

  always_comb begin
    kind_seen = '0;
    recorded = '0;
    tag_ce_valid = 1'b0;
    data_ce_valid = 1'b0;
    for (int i = 0; i < ErrSources; i++) begin
      if (events_q[i].valid && int'(events_q[i].kind) < ErrKinds) begin
        kind_seen[events_q[i].kind] = 1'b1;
      end
      recorded[i] = events_q[i].valid && is_recorded(events_q[i].kind);
    end

    // An uncorrectable event carries the corrected words of its operation too. Several
    // sources may report in one cycle, so the steps add.
    tag_ce_parts  = '0;
    data_ce_parts = '0;
    for (int i = 0; i < ErrSources; i++) begin
      if (events_q[i].valid && events_q[i].ce_count != '0) begin
        if (is_tag_kind(events_q[i].kind)) begin
          tag_ce_valid = 1'b1;
          tag_ce_parts[i] = events_q[i].ce_count;
        end
        if (is_data_kind(events_q[i].kind)) begin
          data_ce_valid = 1'b1;
          data_ce_parts[i] = events_q[i].ce_count;
        end
      end
    end
    tag_ce_step  = sum_counts(tag_ce_parts);
    data_ce_step = sum_counts(data_ce_parts);
    if (tag_ce_valid) kind_seen[ERR_TAG_CE] = 1'b1;
    if (data_ce_valid) kind_seen[ERR_DATA_CE] = 1'b1;
  end

  // FIRST-ERROR RECORD
  // The lowest source index wins. Events of the same cycle that lose are counted as overflow.
  always_comb begin
    logic found;
    found = 1'b0;
    record_extra = 1'b0;
    record_new = '0;
    for (int i = 0; i < ErrSources; i++) begin
      if (recorded[i]) begin
        if (found) record_extra = 1'b1;
        else record_new = make_record(events_q[i]);
        found = 1'b1;
      end
    end
    record_take = found;
  end

  assign record_free = !state_q.record.valid || regs_err_ctrl.record_clear;

  // NEXT STATE
  always_comb begin
    state_d = state_q;

    state_d.status = ((state_q.status & ~regs_err_ctrl.status_clear) | kind_seen) & ~ErrKinds'(1);

    if (regs_err_ctrl.record_clear) state_d.record = '0;
    if (record_take) begin
      if (record_free) begin
        state_d.record = record_new;
        state_d.record.overflow = record_extra;
      end else begin
        state_d.record.overflow = 1'b1;
      end
    end

    // a clear takes effect first, so errors of the same cycle still count
    if (regs_err_ctrl.tag_ce_clear) state_d.tag_ce_count = '0;
    if (regs_err_ctrl.data_ce_clear) state_d.data_ce_count = '0;
    if (tag_ce_valid) state_d.tag_ce_count = saturating_add(state_d.tag_ce_count, tag_ce_step);
    if (data_ce_valid) begin
      state_d.data_ce_count = saturating_add(state_d.data_ce_count, data_ce_step);
    end

    state_d.irq = (state_d.status & regs_err_ctrl.irq_enable) != '0;
  end

  assign state_en = (kind_seen != '0) || (regs_err_ctrl.status_clear != '0) ||
      regs_err_ctrl.record_clear || regs_err_ctrl.tag_ce_clear || regs_err_ctrl.data_ce_clear ||
      (state_q.irq != state_d.irq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= '0;
    else if (state_en) state_q <= state_d;
  end

  // OUTPUTS
  always_comb begin
    err_regs_status = '0;
    err_regs_status.status = state_q.status;
    err_regs_status.record = state_q.record;
    err_regs_status.tag_ce_count = state_q.tag_ce_count;
    err_regs_status.data_ce_count = state_q.data_ce_count;
  end

  assign slice_irq = state_q.irq;

endmodule
