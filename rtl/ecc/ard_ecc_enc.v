// SECDED encoder

module ard_ecc_enc (
    input  [63:0] enc_data,
    output [ 7:0] enc_check
);

  // The shared table also holds the poison pattern used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_ecc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  genvar row_idx;
  genvar bit_idx;

  // Parity of the data bits selected by each check row
  generate
    for (row_idx = 0; row_idx < ARD_ECC_CHECK_W; row_idx = row_idx + 1) begin : g_row
      wire [ARD_ECC_DATA_W-1:0] enc_row_mask;

      for (bit_idx = 0; bit_idx < ARD_ECC_DATA_W; bit_idx = bit_idx + 1) begin : g_bit
        assign enc_row_mask[bit_idx] = ARD_ECC_HCOL[bit_idx*ARD_ECC_CHECK_W+row_idx];
      end

      assign enc_check[row_idx] = ^(enc_data & enc_row_mask);
    end
  endgenerate

endmodule
