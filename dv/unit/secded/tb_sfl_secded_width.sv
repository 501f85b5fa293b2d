// Exhaustive single and double error sweep of one SECDED width.
module tb_sfl_secded_width #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned EXPECTED_CHECK_W = 8,
    parameter int unsigned WORDS = 12
) (
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned CHECK_W = sfl_secded_pkg::check_width(DATA_W);
  localparam int unsigned HAMMING_W = EXPECTED_CHECK_W - 1;
  localparam int unsigned CODE_W = DATA_W + EXPECTED_CHECK_W;

  logic [DATA_W-1:0] enc_data;
  logic enc_poison;
  logic [CHECK_W-1:0] enc_check;
  logic [DATA_W-1:0] dec_data;
  logic [CHECK_W-1:0] dec_check;
  logic [DATA_W-1:0] dec_data_fixed;
  logic dec_corrected;
  logic dec_uncorrectable;
  logic dec_poisoned;

  sfl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data  (enc_data),
      .poison(enc_poison),
      .check (enc_check)
  );

  sfl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data         (dec_data),
      .check        (dec_check),
      .data_fixed   (dec_data_fixed),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable),
      .poisoned     (dec_poisoned)
  );

  // REFERENCE CODE
  // Positions 1..n hold the codeword in Hamming order and position 0 holds
  // the overall parity. The syndrome is the XOR of the set positions.
  int unsigned position_of_data[DATA_W];
  int unsigned position_of_check[EXPECTED_CHECK_W];

  function automatic void build_positions();
    int unsigned next;
    next = 1;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      while ((next & (next - 1)) == 0) next++;
      position_of_data[j] = next;
      next++;
    end
    for (int unsigned k = 0; k < HAMMING_W; k++) position_of_check[k] = 1 << k;
    position_of_check[HAMMING_W] = 0;
  endfunction

  function automatic int unsigned xor_of_positions(logic [DATA_W-1:0] data,
                                                   logic [EXPECTED_CHECK_W-1:0] check);
    int unsigned value;
    value = 0;
    for (int unsigned j = 0; j < DATA_W; j++) if (data[j]) value ^= position_of_data[j];
    for (int unsigned k = 0; k < HAMMING_W; k++) if (check[k]) value ^= position_of_check[k];
    return value;
  endfunction

  function automatic logic [EXPECTED_CHECK_W-1:0] model_encode(logic [DATA_W-1:0] data);
    logic [EXPECTED_CHECK_W-1:0] check;
    int unsigned value;
    value = xor_of_positions(data, '0);
    for (int unsigned k = 0; k < HAMMING_W; k++) check[k] = value[k];
    check[HAMMING_W] = 1'b0;
    check[HAMMING_W] = ^{data, check};
    return check;
  endfunction

  function automatic logic [EXPECTED_CHECK_W-1:0] model_poison();
    logic [EXPECTED_CHECK_W-1:0] pattern;
    pattern = '0;
    for (int unsigned k = 0; k < HAMMING_W; k++) pattern[k] = 1'b1;
    pattern[HAMMING_W] = (HAMMING_W % 2) == 0;
    return pattern;
  endfunction

  // CHECK HELPERS
  task automatic expect_decode(
      input string what, input logic [DATA_W-1:0] data, input logic [EXPECTED_CHECK_W-1:0] check,
      input logic [DATA_W-1:0] data_expected, input logic corrected, input logic uncorrectable,
      input logic poison_known, input logic poisoned);
    dec_data  = data;
    dec_check = CHECK_W'(check);
    #1;
    checks++;
    if (dec_corrected !== corrected || dec_uncorrectable !== uncorrectable ||
        (poison_known && dec_poisoned !== poisoned) ||
        (!uncorrectable && dec_data_fixed !== data_expected)) begin
      errors++;
      if (errors < 10) begin
        $display("FAIL secded W=%0d %s: data %h check %b -> fixed %h c%b u%b p%b", DATA_W, what,
                 data, check, dec_data_fixed, dec_corrected, dec_uncorrectable, dec_poisoned);
      end
    end
  endtask

  task automatic sweep_word(input logic [DATA_W-1:0] data);
    logic [CODE_W-1:0] code;
    logic [CODE_W-1:0] bad;
    logic [EXPECTED_CHECK_W-1:0] check_model;

    // ENCODE
    enc_data   = data;
    enc_poison = 1'b0;
    #1;
    check_model = model_encode(data);
    checks++;
    if (enc_check !== CHECK_W'(check_model)) begin
      errors++;
      $display("FAIL secded W=%0d encode %h: got %b want %b", DATA_W, data, enc_check, check_model);
    end
    code = {check_model, data};
    expect_decode("clean", data, check_model, data, 1'b0, 1'b0, 1'b1, 1'b0);

    // SINGLE ERRORS
    for (int unsigned a = 0; a < CODE_W; a++) begin
      bad = code;
      bad[a] ^= 1'b1;
      expect_decode("single", bad[DATA_W-1:0], bad[CODE_W-1:DATA_W], data, 1'b1, 1'b0, 1'b1, 1'b0);
    end

    // DOUBLE ERRORS
    for (int unsigned a = 0; a < CODE_W; a++) begin
      for (int unsigned b = a + 1; b < CODE_W; b++) begin
        bad = code;
        bad[a] ^= 1'b1;
        bad[b] ^= 1'b1;
        expect_decode("double", bad[DATA_W-1:0], bad[CODE_W-1:DATA_W], data, 1'b0, 1'b1, 1'b1,
                      1'b0);
      end
    end

    // POISON
    enc_poison = 1'b1;
    #1;
    checks++;
    if (enc_check !== CHECK_W'(check_model ^ model_poison())) begin
      errors++;
      $display("FAIL secded W=%0d poison encode %h: got %b", DATA_W, data, enc_check);
    end
    code = {check_model ^ model_poison(), data};
    expect_decode("poison", data, code[CODE_W-1:DATA_W], data, 1'b0, 1'b1, 1'b1, 1'b1);
    for (int unsigned a = 0; a < CODE_W; a++) begin
      bad = code;
      bad[a] ^= 1'b1;
      expect_decode("poison+single", bad[DATA_W-1:0], bad[CODE_W-1:DATA_W], data, 1'b0, 1'b1, 1'b0,
                    1'b0);
    end
  endtask

  initial begin
    logic [DATA_W-1:0] word;
    done = 1'b0;
    errors = 0;
    checks = 0;
    enc_data = '0;
    enc_poison = 1'b0;
    dec_data = '0;
    dec_check = '0;
    build_positions();

    if (CHECK_W != EXPECTED_CHECK_W) begin
      errors++;
      $display("FAIL secded W=%0d: %0d check bits, want %0d", DATA_W, CHECK_W, EXPECTED_CHECK_W);
    end else begin
      sweep_word('0);
      sweep_word('1);
      for (int unsigned w = 0; w < WORDS; w++) begin
        for (int unsigned b = 0; b < DATA_W; b++) word[b] = 1'($urandom);
        sweep_word(word);
      end
    end
    done = 1'b1;
  end

endmodule
