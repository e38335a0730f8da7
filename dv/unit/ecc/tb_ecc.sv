// ECC codec unit test

module tb_ecc;

  `include "ard_ecc_defs.vh"

  localparam CODE_W = 72;
  localparam RANDOM_WORDS = 2000;
  localparam SINGLE_WORDS = 8;
  localparam DOUBLE_WORDS = 2;
  localparam POISON_WORDS = 1000;

  reg     [63:0] enc_data;
  wire    [ 7:0] enc_check;
  reg     [63:0] dec_data;
  reg     [ 7:0] dec_check;
  wire    [63:0] dec_data_fixed;
  wire    [ 7:0] dec_syndrome;
  wire           dec_corrected;
  wire           dec_uncorrectable;

  integer        pass_count;
  integer        fail_count;
  integer        seed;

  ard_ecc_enc u_enc (
      .enc_data (enc_data),
      .enc_check(enc_check)
  );

  ard_ecc_dec u_dec (
      .dec_data         (dec_data),
      .dec_check        (dec_check),
      .dec_data_fixed   (dec_data_fixed),
      .dec_syndrome     (dec_syndrome),
      .dec_corrected    (dec_corrected),
      .dec_uncorrectable(dec_uncorrectable)
  );

  // Column of code bit i: data columns first, then the unit check columns
  function automatic [7:0] code_column(input integer pos);
    if (pos < 64) code_column = ARD_ECC_HCOL[pos*8+:8];
    else code_column = 8'd1 << (pos - 64);
  endfunction

  // Reference check byte: XOR of the columns of the set data bits
  function automatic [7:0] model_check(input [63:0] data);
    integer pos;
    reg [7:0] acc;
    acc = 8'd0;
    for (pos = 0; pos < 64; pos = pos + 1) begin
      if (data[pos]) acc = acc ^ code_column(pos);
    end
    model_check = acc;
  endfunction

  function automatic [63:0] random_word(input integer dummy);
    reg [63:0] value;
    value = {$urandom(), $urandom()};
    case (dummy % 4)
      0: random_word = value;
      1: random_word = value & {$urandom(), $urandom()};
      2: random_word = value | {$urandom(), $urandom()};
      default: random_word = (dummy % 8 == 3) ? 64'd0 : ~64'd0;
    endcase
  endfunction

  task automatic check(input cond, input [8*64-1:0] what);
    if (cond) pass_count = pass_count + 1;
    else begin
      fail_count = fail_count + 1;
      if (fail_count < 20) $display("FAIL: %0s", what);
    end
  endtask

  // Drive a code word with an error pattern and let the decoder settle
  task automatic apply(input [63:0] data, input [7:0] check_byte, input [71:0] flip);
    dec_data  = data ^ flip[63:0];
    dec_check = check_byte ^ flip[71:64];
    #1;
  endtask

  integer word_idx;
  integer pos_a;
  integer pos_b;
  integer col_idx;
  integer weight;
  reg [63:0] word;
  reg [7:0] golden;
  reg [71:0] flip;
  reg table_ok;

  initial begin
    pass_count = 0;
    fail_count = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ecc: seed %0d", seed);

    // Check the matrix properties
    $display("tb_ecc: checking the check matrix");
    table_ok = 1'b1;
    for (pos_a = 0; pos_a < CODE_W; pos_a = pos_a + 1) begin
      weight = $countones(code_column(pos_a));
      if (weight % 2 == 0) table_ok = 1'b0;
      if (code_column(pos_a) == ARD_ECC_POISON) table_ok = 1'b0;
      for (pos_b = pos_a + 1; pos_b < CODE_W; pos_b = pos_b + 1) begin
        if (code_column(pos_a) == code_column(pos_b)) table_ok = 1'b0;
      end
    end
    check(table_ok && ARD_ECC_POISON != 8'd0,
          "matrix columns distinct and odd, poison not a column");

    // Clean words
    $display("tb_ecc: %0d error-free words", RANDOM_WORDS);
    for (word_idx = 0; word_idx < RANDOM_WORDS; word_idx = word_idx + 1) begin
      word = random_word(word_idx);
      enc_data = word;
      #1;
      golden = model_check(word);
      check(enc_check === golden, "encoder check byte");
      apply(word, golden, 72'd0);
      check(
          dec_data_fixed === word && dec_syndrome === 8'd0 && !dec_corrected && !dec_uncorrectable,
          "clean word passes");
    end

    // Every single-bit error
    $display("tb_ecc: single-bit errors on %0d words", SINGLE_WORDS);
    for (word_idx = 0; word_idx < SINGLE_WORDS; word_idx = word_idx + 1) begin
      word   = random_word(word_idx);
      golden = model_check(word);
      for (pos_a = 0; pos_a < CODE_W; pos_a = pos_a + 1) begin
        flip = 72'd1 << pos_a;
        apply(word, golden, flip);
        check(dec_data_fixed === word && dec_syndrome === code_column(pos_a
              ) && dec_corrected && !dec_uncorrectable, "single-bit error corrected");
      end
    end

    // Every double-bit error
    $display("tb_ecc: double-bit errors on %0d words", DOUBLE_WORDS);
    for (word_idx = 0; word_idx < DOUBLE_WORDS; word_idx = word_idx + 1) begin
      word   = random_word(word_idx);
      golden = model_check(word);
      for (pos_a = 0; pos_a < CODE_W; pos_a = pos_a + 1) begin
        for (pos_b = pos_a + 1; pos_b < CODE_W; pos_b = pos_b + 1) begin
          flip = (72'd1 << pos_a) | (72'd1 << pos_b);
          apply(word, golden, flip);
          check(dec_syndrome === (code_column(pos_a) ^ code_column(pos_b
                )) && !dec_corrected && dec_uncorrectable, "double-bit error detected");
        end
      end
    end

    // Poisoned words
    $display("tb_ecc: %0d poisoned words", POISON_WORDS);
    for (word_idx = 0; word_idx < POISON_WORDS; word_idx = word_idx + 1) begin
      word = random_word(word_idx);
      apply(word, model_check(word) ^ ARD_ECC_POISON, 72'd0);
      check(dec_syndrome === ARD_ECC_POISON && !dec_corrected && dec_uncorrectable,
            "poisoned word uncorrectable");
    end

    // Column sweep of the decoder's own table against the model
    for (col_idx = 0; col_idx < 64; col_idx = col_idx + 1) begin
      apply(64'd1 << col_idx, model_check(64'd1 << col_idx), 72'd0);
      check(dec_syndrome === 8'd0, "unit data word clean");
    end

    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "tb_ecc failed");
    $finish;
  end

endmodule
