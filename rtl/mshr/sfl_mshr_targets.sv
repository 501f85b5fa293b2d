// MSHR target lists, one RAM row per target place, written the cycle after P3 and read into F2.
module sfl_mshr_targets
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // Only the valid and allocate bits, the index and the target are used.
    // verilator lint_off UNUSEDSIGNAL
    input  mshr_cmd_t                pipe_mshr_cmd_p3,
    // verilator lint_on UNUSEDSIGNAL
    input  target_slot_t [Mshrs-1:0] table_target_slots,
    input  logic                     fill_target_read_en_f0,
    input  target_addr_t             fill_target_read_addr_f0,
    input  logic                     fill_target_load_f1,
    input  logic                     fill_target_wdb_room_f1,
    output mshr_target_t             target_fill_data_f2,
    output wdb_ref_t                 mshr_ingress_wdb_read
);

  typedef struct packed {
    logic         valid;
    target_addr_t addr;
    mshr_target_t target;
  } target_write_t;

  target_slot_t  cmd_slot_p3;
  target_write_t target_write_p4_q;
  target_write_t target_write_p4_d;
  logic          target_write_p4_en;
  mshr_target_t  ram_target_f1;
  mshr_target_t  target_f2_q;
  logic          wdb_read_f2_q;
  logic          wdb_read_f2_d;
  logic          wdb_read_f2_en;

  // P3 TARGET PLACE
  // The place is selected here rather than in the table, so the late P3 index meets it without
  // a route between parts.
  assign cmd_slot_p3 = pipe_mshr_cmd_p3.allocate ? '0 : table_target_slots[pipe_mshr_cmd_p3.index];

  // P4 WRITE
  // The write is registered to take the late P3 command off the RAM inputs. The walk reads the
  // second target of a list no earlier than two cycles after its last join, because joins stop
  // the cycle after the R beat's push, the pop comes a cycle after the push at the earliest, and
  // the second target is read the cycle after the pop. The first target is written the cycle
  // after the allocation, before the R beat can return.
  always_comb begin
    target_write_p4_d.valid  = pipe_mshr_cmd_p3.valid;
    target_write_p4_d.addr   = {pipe_mshr_cmd_p3.index, cmd_slot_p3};
    target_write_p4_d.target = pipe_mshr_cmd_p3.target;
  end

  assign target_write_p4_en = pipe_mshr_cmd_p3.valid || target_write_p4_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) target_write_p4_q <= '0;
    else if (target_write_p4_en) target_write_p4_q <= target_write_p4_d;
  end

  // TARGET RAM
  sfl_ram_1r1w #(
      .DEPTH(TargetSlots),
      .WIDTH(TargetWordBits)
  ) u_ram (
      .clk    (clk),
      .rd_en  (fill_target_read_en_f0),
      .rd_addr(fill_target_read_addr_f0),
      .rd_data(ram_target_f1),
      .wr_en  (target_write_p4_q.valid),
      .wr_addr(target_write_p4_q.addr),
      .wr_mask('1),
      .wr_data(target_write_p4_q.target)
  );

  // F2 REGISTER
  // The macro's clock-to-output stays inside this part. The walk reads a target a cycle ahead of
  // its issue, and the output holds until the issue loads it here.
  always_ff @(posedge clk) begin
    if (fill_target_load_f1) target_f2_q <= ram_target_f1;
  end

  assign target_fill_data_f2 = target_f2_q;

  // F2 WRITE-DATA READ
  // Ingress answers the read with its grant in the same cycle, so the valid bit is a flop of this
  // part. It loads the fill engine's next room bit with the write flag of the target that F2
  // will hold.
  assign wdb_read_f2_d = fill_target_wdb_room_f1 &&
      (fill_target_load_f1 ? ram_target_f1.is_write : target_f2_q.is_write);
  assign wdb_read_f2_en = wdb_read_f2_d || wdb_read_f2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wdb_read_f2_q <= 1'b0;
    else if (wdb_read_f2_en) wdb_read_f2_q <= wdb_read_f2_d;
  end

  assign mshr_ingress_wdb_read.valid = wdb_read_f2_q;
  assign mshr_ingress_wdb_read.index = target_f2_q.wdb_index;

endmodule
