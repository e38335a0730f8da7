// ECC line address

module ard_map_ecc_addr (
    input  [ 1:0] csr_bank_org,
    input         csr_two_ranks,
    input         csr_bl32,
    input  [ 4:0] csr_row_bits,
    input  [32:8] ecc_data_addr,
    output [33:5] ecc_line_addr
);

  // Only the geometry and map codes of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg  [4:0] row_width;
  wire [4:0] base_shift;
  wire [32:8] data_chunk;

  // Clamp the row width
  always @(*) begin
    if (csr_row_bits < 5'd14) begin
      row_width = 5'd14;
    end else if (csr_row_bits > 5'd18) begin
      row_width = 5'd18;
    end else begin
      row_width = csr_row_bits;
    end
  end

  // Align to one access of the region, 64 B with BL32 and 32 B with BL16
  assign data_chunk = {ecc_data_addr[32:9], ecc_data_addr[8] & ~csr_bl32};

  // Place the check bytes in the top eighth
  // The region starts at 7/8 of the capacity and data below it maps to at most
  // 7/64 of the capacity, so the offset is ORed in rather than added.
  assign base_shift = row_width + ((csr_bank_org == ARD_ORG_8B) ? 5'd6 : 5'd7) + {4'd0, csr_two_ranks};
  assign ecc_line_addr = (29'd7 << base_shift) | {4'd0, data_chunk};

endmodule
