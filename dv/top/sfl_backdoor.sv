// Test-side access to the flop array of one RAM wrapper.
module sfl_backdoor_ram #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = 6
) (
    input logic              clk,
    input logic              write,
    input logic [ADDR_W-1:0] write_row,
    input logic [ WIDTH-1:0] write_mask
);

  localparam int unsigned ChunkBits = 32;

  import "DPI-C" context function void sfl_backdoor_register(
    input string       path,
    input int unsigned depth,
    input int unsigned width
  );

  export "DPI-C" function sfl_backdoor_peek;
  export "DPI-C" function sfl_backdoor_poke;
  export "DPI-C" function sfl_backdoor_stick;
  export "DPI-C" function sfl_backdoor_unstick;
  export "DPI-C" function sfl_backdoor_writes;

  // STUCK BITS
  logic        [WIDTH-1:0] stuck_mask    [int unsigned];
  logic                    stuck_any;
  logic                    stuck_write_q;
  int unsigned             stuck_row_q;
  logic        [WIDTH-1:0] stuck_flip_q;

  // PEEK AND POKE
  // Rows and bits out of range read as zero and are not written.
  function automatic int unsigned sfl_backdoor_peek(input int unsigned row,
                                                    input int unsigned offset);
    int unsigned value;
    value = 0;
    if (row < DEPTH) begin
      for (int unsigned b = 0; b < ChunkBits; b++) begin
        if (offset + b < WIDTH) value[b] = g_flop.mem[row][offset+b];
      end
    end
    return value;
  endfunction

  function automatic void sfl_backdoor_poke(input int unsigned row, input int unsigned offset,
                                            input int unsigned value, input int unsigned mask);
    if (row < DEPTH) begin
      for (int unsigned b = 0; b < ChunkBits; b++) begin
        if (offset + b < WIDTH && mask[b]) g_flop.mem[row][offset+b] = value[b];
      end
    end
  endfunction

  // The bits are flipped at once and again after every write that covers them.
  function automatic void sfl_backdoor_stick(input int unsigned row, input int unsigned offset,
                                             input int unsigned mask);
    logic [WIDTH-1:0] bits;
    if (row < DEPTH) begin
      bits = stuck_mask.exists(row) ? stuck_mask[row] : '0;
      for (int unsigned b = 0; b < ChunkBits; b++) begin
        if (offset + b < WIDTH && mask[b]) begin
          bits[offset+b] = 1'b1;
          g_flop.mem[row][offset+b] = !g_flop.mem[row][offset+b];
        end
      end
      stuck_mask[row] = bits;
      stuck_any = 1'b1;
    end
  endfunction

  function automatic void sfl_backdoor_unstick();
    stuck_mask.delete();
    stuck_any = 1'b0;
  endfunction

  // WRITE COUNT
  longint unsigned write_count;

  function automatic longint unsigned sfl_backdoor_writes();
    return write_count;
  endfunction

  always @(posedge clk) begin
    if (write) write_count <= write_count + 1;
  end

  // A write lands at the rising edge, so the flip is applied at the falling
  // edge after it, before the next read can see the row.
  always @(posedge clk) begin
    if (stuck_any && write && stuck_mask.exists(32'(write_row))) begin
      stuck_write_q <= 1'b1;
      stuck_row_q   <= 32'(write_row);
      stuck_flip_q  <= stuck_mask[32'(write_row)] & write_mask;
    end else begin
      stuck_write_q <= 1'b0;
    end
  end

  always @(negedge clk) begin
    if (stuck_write_q) g_flop.mem[stuck_row_q] = g_flop.mem[stuck_row_q] ^ stuck_flip_q;
  end

  initial begin
    write_count = 0;
    stuck_write_q = 1'b0;
    stuck_any = 1'b0;
    sfl_backdoor_register($sformatf("%m"), DEPTH, WIDTH);
  end

endmodule

bind sfl_ram_1p sfl_backdoor_ram #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_backdoor (
    .clk       (clk),
    .write     (en && we),
    .write_row (addr),
    .write_mask({WIDTH{1'b1}})
);

bind sfl_ram_1r1w sfl_backdoor_ram #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_backdoor (
    .clk       (clk),
    .write     (wr_en),
    .write_row (wr_addr),
    .write_mask(wr_mask)
);
