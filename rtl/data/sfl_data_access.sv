// P4 stage, bank conflicts, held write, fill port and bank selects of the data array.
module sfl_data_access
  import sfl_pkg::*;
  import sfl_data_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TAG PIPELINE
    input  logic      pipe_stall,
    input  data_cmd_t pipe_data_cmd_p3,
    output logic      data_pipe_stall_req,

    // WRITE-DATA BUFFER
    output wdb_ref_t data_ingress_wdb_read_p4,

    // FILLS
    input  fill_write_t mshr_data_fill,
    output logic        data_mshr_fill_ready,

    // READ AND WRITE STAGES
    output data_cmd_t    access_read_cmd_p4,
    output read_select_t access_group_read_p4,
    input  bank_write_t read_access_stage_p6,
    input  data_word_t  write_access_word_p7,

    // WAYS
    output bank_select_t [Ways-1:0][SubBanks-1:0] access_way_select,
    output bank_addr_t                            access_way_addr_p4,
    output bank_addr_t                            access_way_addr_p7,
    output bank_addr_t                            access_way_addr_held,
    output bank_addr_t                            access_way_addr_fill,
    output data_word_t                            access_way_word_held,
    output data_word_t                            access_way_word_fill
);

  localparam int unsigned WaitBits = $clog2(StarveCycles);

  typedef struct packed {
    logic                starve;      // stall requested until the fill is written
    logic [WaitBits-1:0] wait_count;  // cycles the fill has waited
  } fill_state_t;

  // STAGE REGISTERS
  data_cmd_t   stage_p4_q;
  bank_write_t stage_p7_q;
  bank_write_t held_q;
  bank_write_t held_d;
  data_word_t  word_held_q;
  fill_state_t fill_q;
  fill_state_t fill_d;

  // P4 READ
  logic        read_now_p4;

  assign read_now_p4 = stage_p4_q.valid && stage_p4_q.read_line && !pipe_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_p4_q <= '0;
    else if (!pipe_stall) stage_p4_q <= pipe_data_cmd_p3;
  end

  assign access_read_cmd_p4 = stage_p4_q;

  always_comb begin
    access_group_read_p4.valid = stage_p4_q.valid;
    access_group_read_p4.set   = stage_p4_q.set;
    access_group_read_p4.way   = stage_p4_q.way;
  end

  always_comb begin
    data_ingress_wdb_read_p4.valid = stage_p4_q.valid && stage_p4_q.use_wdb;
    data_ingress_wdb_read_p4.index = stage_p4_q.wdb_index;
  end

  // P7 WRITE
  // The set and way of the P7 write are registered here from P6, as the write part registers
  // its word, so the bank compares and selects start at flops of this part.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_p7_q <= '0;
    else if (read_access_stage_p6.write || stage_p7_q.write) stage_p7_q <= read_access_stage_p6;
  end

  // BANK CONFLICT AND FILL STALL
  // A P4 read goes ahead of a P7 write to the same bank, and the write is held for one cycle,
  // in which the pipeline stalls. The stall request then comes from flops only, because the
  // tag pipeline spreads it over every stage. The set interlock keeps a younger operation of
  // the same set at least two cycles behind the P7 write, so it reads the line after the held
  // write.
  bank_t bank_p4;
  bank_t bank_p7;
  bank_t bank_held;
  bank_t bank_fill;
  logic  hold_p7;

  assign bank_p4 = bank_of(stage_p4_q.set, stage_p4_q.way);
  assign bank_p7 = bank_of(stage_p7_q.set, stage_p7_q.way);
  assign bank_held = bank_of(held_q.set, held_q.way);
  assign bank_fill = bank_of(mshr_data_fill.set, mshr_data_fill.way);

  assign hold_p7 = stage_p7_q.write &&
                       ((read_now_p4 && bank_p4 == bank_p7) || (held_q.write && bank_held == bank_p7));

  always_comb begin
    held_d.write = hold_p7;
    held_d.set   = stage_p7_q.set;
    held_d.way   = stage_p7_q.way;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else if (hold_p7 || held_q.write) held_q <= held_d;
  end

  always_ff @(posedge clk) begin
    if (hold_p7) word_held_q <= write_access_word_p7;
  end

  // FILL PORT
  // A stall keeps P4 off the banks but not P7 or the held write, so the starvation stall is
  // held until the fill is written. Both are empty after at most four stall cycles.
  // P4 counts as busy in any other stall too, so the fill port does not wait for pipe_stall,
  // which arrives late from the tag pipeline.
  logic fill_blocked;
  logic fill_p4_busy;

  assign fill_p4_busy = stage_p4_q.valid && stage_p4_q.read_line && !fill_q.starve;
  assign fill_blocked = (fill_p4_busy && bank_p4 == bank_fill) ||
                        (stage_p7_q.write && bank_p7 == bank_fill) ||
                        (held_q.write && bank_held == bank_fill);
  assign data_mshr_fill_ready = mshr_data_fill.valid && !fill_blocked;

  always_comb begin
    fill_d = fill_q;
    if (!mshr_data_fill.valid || data_mshr_fill_ready) begin
      fill_d = '0;
    end else if (!fill_q.starve) begin
      if (fill_q.wait_count == WaitBits'(StarveCycles - 1)) begin
        fill_d.starve = 1'b1;
        fill_d.wait_count = '0;
      end else begin
        fill_d.wait_count = fill_q.wait_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_q <= '0;
    else if (mshr_data_fill.valid || fill_q != '0) fill_q <= fill_d;
  end

  // STALL REQUEST
  // The request is registered whole, as the OR of the next held write and the next starvation
  // stall, so it leaves this part from one flop.
  logic stall_req_q;
  logic stall_req_d;

  assign stall_req_d = hold_p7 || fill_d.starve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_req_q <= 1'b0;
    else if (stall_req_d || stall_req_q) stall_req_q <= stall_req_d;
  end

  assign data_pipe_stall_req = stall_req_q;

  sfl_data_line_enc u_fill_enc (
      .data  (mshr_data_fill.data),
      .poison(mshr_data_fill.poison),
      .word  (access_way_word_fill)
  );

  // BANK SELECTS
  logic [Ways-1:0][SubBanks-1:0] read_hit_p4;
  logic [Ways-1:0][SubBanks-1:0] write_hit_p7;
  logic [Ways-1:0][SubBanks-1:0] write_hit_held;
  logic [Ways-1:0][SubBanks-1:0] fill_hit;

  assign access_way_addr_p4   = bank_addr_t'(stage_p4_q.set);
  assign access_way_addr_p7   = bank_addr_t'(stage_p7_q.set);
  assign access_way_addr_held = bank_addr_t'(held_q.set);
  assign access_way_addr_fill = bank_addr_t'(mshr_data_fill.set);
  assign access_way_word_held = word_held_q;

  for (genvar w = 0; w < Ways; w++) begin : g_select_way
    for (genvar s = 0; s < SubBanks; s++) begin : g_select_sub_bank
      localparam bank_t Bank = '{way: way_t'(w), sub_bank: sub_bank_t'(s)};

      assign read_hit_p4[w][s] = read_now_p4 && bank_p4 == Bank;
      assign write_hit_held[w][s] = held_q.write && bank_held == Bank;
      assign write_hit_p7[w][s] = stage_p7_q.write && !hold_p7 && bank_p7 == Bank;
      assign fill_hit[w][s] = data_mshr_fill_ready && bank_fill == Bank;

      // The data selects leave out the late P4 read, which only takes the address.
      always_comb begin
        access_way_select[w][s].read_p4    = read_hit_p4[w][s];
        access_way_select[w][s].write_p7   = write_hit_p7[w][s];
        access_way_select[w][s].write_held = write_hit_held[w][s];
        access_way_select[w][s].write_fill = fill_hit[w][s];
        access_way_select[w][s].data_p7    = stage_p7_q.write && bank_p7 == Bank;
      end
    end
  end

endmodule
