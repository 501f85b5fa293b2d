// Copies of the tag pipeline's P1 fields kept by the units that answer in P1.
module sfl_slice_copy_chk
  import sfl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pipe_known_p1,
    input line_addr_t                  pipe_addr_p1,
    input set_t                        pipe_set_p1,
    input logic       [OpcodeBits-1:0] pipe_opcode_p1,
    input part_t                       pipe_partition_p1,
    input lookup_t                     wbb_lookup_p1,
    input logic       [OpcodeBits-1:0] rsp_opcode_p1,
    input part_t                       rsp_partition_p1
);

  // WRITE TRACKER
  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_lookup_p1.valid == pipe_known_p1 && wbb_lookup_p1.addr == pipe_addr_p1 &&
      wbb_lookup_p1.set == pipe_set_p1)
  else $error("sfl_slice: write tracker lookup differs from the tag pipeline's P1 op");

  // RESPONSE UNIT
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_opcode_p1 == pipe_opcode_p1 && rsp_partition_p1 == pipe_partition_p1)
  else $error("sfl_slice: stash override request differs from the tag pipeline's P1 op");

endmodule

bind sfl_slice sfl_slice_copy_chk u_sfl_slice_copy_chk (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .pipe_known_p1    (u_tag_pipe.mesh_known_p1),
    .pipe_addr_p1     (u_tag_pipe.op_p1.req.addr),
    .pipe_set_p1      (u_tag_pipe.stage_p1_q.set),
    .pipe_opcode_p1   (u_tag_pipe.op_p1.req.opcode),
    .pipe_partition_p1(u_tag_pipe.op_p1.req.partition),
    .wbb_lookup_p1    (u_wbb.lookup_p1_q),
    .rsp_opcode_p1    (u_stash_rsp.override_p1_q.opcode),
    .rsp_partition_p1 (u_stash_rsp.override_p1_q.partition)
);
