// SECDED decoder

module ard_ecc_dec (
    input  [63:0] dec_data,
    input  [ 7:0] dec_check,
    output [63:0] dec_data_fixed,
    output [ 7:0] dec_syndrome,
    output        dec_corrected,
    output        dec_uncorrectable
);

  // The shared table also holds the poison pattern used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_ecc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [ARD_ECC_CHECK_W-1:0] dec_recomputed;
  wire [ ARD_ECC_DATA_W-1:0] dec_data_hit;
  wire [ARD_ECC_CHECK_W-1:0] dec_check_hit;

  genvar bit_idx;

  // Recompute check bits
  ard_ecc_enc u_enc (
      .enc_data (dec_data),
      .enc_check(dec_recomputed)
  );

  assign dec_syndrome = dec_recomputed ^ dec_check;

  // Match the syndrome against every column
  generate
    for (bit_idx = 0; bit_idx < ARD_ECC_DATA_W; bit_idx = bit_idx + 1) begin : g_data
      assign dec_data_hit[bit_idx] =
          (dec_syndrome == ARD_ECC_HCOL[bit_idx*ARD_ECC_CHECK_W+:ARD_ECC_CHECK_W]);
    end

    for (bit_idx = 0; bit_idx < ARD_ECC_CHECK_W; bit_idx = bit_idx + 1) begin : g_check
      assign dec_check_hit[bit_idx] = (dec_syndrome == (8'd1 << bit_idx));
    end
  endgenerate

  // Flip the matched data bit
  assign dec_data_fixed = dec_data ^ dec_data_hit;

  // Classify
  assign dec_corrected = |dec_data_hit || |dec_check_hit;
  assign dec_uncorrectable = (dec_syndrome != 8'd0) && !dec_corrected;

endmodule
