// Cover points of MSHR occupancy, target lists and fills.
module sfl_mshr_cov
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
    // cover points watch whole port structs and read only some fields
    // verilator lint_off UNUSEDSIGNAL
    input logic                       clk,
    input logic                       rst_n,
    input mshr_check_t                pipe_mshr_check_p2,
    input logic                       mshr_pipe_join_ok_p3,
    input mshr_cmd_t                  pipe_mshr_cmd_p3,
    input logic          [MshrBits:0] mshr_pipe_free_count,
    input logic                       axi_mshr_read_rsp_valid,
    input axi_read_rsp_t              axi_mshr_read_rsp,
    input logic                       mshr_axi_read_rsp_ready,
    input logic                       axi_mshr_accept_valid,
    input mshr_index_t                axi_mshr_accept_tag,
    input mshr_entry_t   [ Mshrs-1:0] table_fill_entries,
    input fill_write_t                mshr_data_fill,
    input logic                       data_mshr_fill_ready,
    input wdb_ref_t                   mshr_ingress_wdb_read,
    input logic                       ingress_mshr_wdb_grant
    // verilator lint_on UNUSEDSIGNAL
);

  typedef struct packed {
    target_count_t [Mshrs-1:0] count;
    logic [Mshrs-1:0]          has_write;
  } targets_t;

  targets_t    targets_q;
  targets_t    targets_d;
  logic        targets_en;
  logic        read_error;
  mshr_check_t check_p3_q;
  mshr_event_t accept_q;
  mshr_entry_t check_entry;
  logic        join_closed_by_push;

  // TARGETS PER MSHR
  assign targets_en = pipe_mshr_cmd_p3.valid;

  always_comb begin
    targets_d = targets_q;
    if (pipe_mshr_cmd_p3.allocate) begin
      targets_d.count[pipe_mshr_cmd_p3.index] = target_count_t'(1);
      targets_d.has_write[pipe_mshr_cmd_p3.index] = pipe_mshr_cmd_p3.target.is_write;
    end else begin
      targets_d.count[pipe_mshr_cmd_p3.index] = targets_q.count[pipe_mshr_cmd_p3.index] + 1'b1;
      targets_d.has_write[pipe_mshr_cmd_p3.index] = targets_q.has_write[pipe_mshr_cmd_p3.index]
          || pipe_mshr_cmd_p3.target.is_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      targets_q <= '0;
    end else if (targets_en) begin
      targets_q <= targets_d;
    end
  end

  assign read_error = axi_mshr_read_rsp_valid && mshr_axi_read_rsp_ready && axi_mshr_read_rsp.error;

  // JOIN CLOSED BY A PUSH
  // The P3 check of an entry that is open in every other way, refused for the push of its R beat
  // in the cycle before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_p3_q <= '0;
    else if (pipe_mshr_check_p2.advance) check_p3_q <= pipe_mshr_check_p2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept_q <= '0;
    else if (axi_mshr_accept_valid || accept_q.valid) begin
      accept_q.valid <= axi_mshr_accept_valid;
      accept_q.index <= axi_mshr_accept_tag;
    end
  end

  assign check_entry = table_fill_entries[check_p3_q.index];
  assign join_closed_by_push = check_p3_q.valid && !mshr_pipe_join_ok_p3 &&
      accept_q.valid && accept_q.index == check_p3_q.index &&
      check_entry.state == MSHR_PENDING && check_entry.addr == check_p3_q.addr &&
      32'(check_entry.targets) < MshrTargets && !(check_entry.bypass && check_p3_q.is_write);

  // COVER POINTS
  cov_mshr_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_pipe_free_count == '0);

  cov_mshr_targets_full :
  cover property (@(posedge clk) disable iff (!rst_n)
                  targets_en && targets_d.count[pipe_mshr_cmd_p3.index] == target_count_t'(MshrTargets));

  cov_mshr_read_error_with_write :
  cover property (@(posedge clk) disable iff (!rst_n)
                  read_error && targets_q.has_write[axi_mshr_read_rsp.tag]);

  cov_mshr_fill_waits_bank :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_data_fill.valid && !data_mshr_fill_ready);

  cov_mshr_wdb_port_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mshr_ingress_wdb_read.valid && !ingress_mshr_wdb_grant);

  cov_mshr_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
                  axi_mshr_read_rsp_valid && !mshr_axi_read_rsp_ready);

  cov_mshr_join_closed_by_push :
  cover property (@(posedge clk) disable iff (!rst_n) join_closed_by_push);

endmodule

bind sfl_mshr sfl_mshr_cov u_sfl_mshr_cov (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pipe_mshr_check_p2     (pipe_mshr_check_p2),
    .mshr_pipe_join_ok_p3   (mshr_pipe_join_ok_p3),
    .pipe_mshr_cmd_p3       (pipe_mshr_cmd_p3),
    .mshr_pipe_free_count   (mshr_pipe_free_count),
    .axi_mshr_read_rsp_valid(axi_mshr_read_rsp_valid),
    .axi_mshr_read_rsp      (axi_mshr_read_rsp),
    .mshr_axi_read_rsp_ready(mshr_axi_read_rsp_ready),
    .axi_mshr_accept_valid  (axi_mshr_accept_valid),
    .axi_mshr_accept_tag    (axi_mshr_accept_tag),
    .table_fill_entries     (u_table.entry_q),
    .mshr_data_fill         (mshr_data_fill),
    .data_mshr_fill_ready   (data_mshr_fill_ready),
    .mshr_ingress_wdb_read  (mshr_ingress_wdb_read),
    .ingress_mshr_wdb_grant (ingress_mshr_wdb_grant)
);
