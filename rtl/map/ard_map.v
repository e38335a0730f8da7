// Address map

module ard_map (
    input                 clk,
    input                 rst_n,
    input      [     1:0] csr_bank_org,
    input                 csr_two_ranks,
    input      [     1:0] csr_map,
    input                 csr_bl32,
    input      [     4:0] csr_row_bits,
    input                 csr_ecc_en,
    // Bits below 32 B do not select a location
    /* verilator lint_off UNUSEDSIGNAL */
    input      [8*33-1:0] axi_rd_addr,
    input      [8*33-1:0] axi_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output     [     7:0] map_rd_rank,
    output     [ 8*4-1:0] map_rd_bank,
    output     [8*18-1:0] map_rd_row,
    output     [ 8*6-1:0] map_rd_col,
    output     [     7:0] map_wr_rank,
    output     [ 8*4-1:0] map_wr_bank,
    output     [8*18-1:0] map_wr_row,
    output     [ 8*6-1:0] map_wr_col,
    output reg [    33:0] map_data_limit
);

  // Only the geometry and map codes of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LIMIT_W = 34;

  genvar port;

  // Decode every port
  generate
    for (port = 0; port < ARD_NPORT; port = port + 1) begin : g_port
      ard_map_decode u_rd_decode (
          .csr_bank_org (csr_bank_org),
          .csr_two_ranks(csr_two_ranks),
          .csr_map      (csr_map),
          .csr_bl32     (csr_bl32),
          .csr_row_bits (csr_row_bits),
          .dec_addr     ({1'b0, axi_rd_addr[port*ARD_ADDR_W+ARD_LADDR_LSB+:ARD_LADDR_W]}),
          .dec_rank     (map_rd_rank[port]),
          .dec_bank     (map_rd_bank[port*ARD_BANK_W+:ARD_BANK_W]),
          .dec_row      (map_rd_row[port*ARD_ROW_W+:ARD_ROW_W]),
          .dec_col      (map_rd_col[port*ARD_COL_W+:ARD_COL_W])
      );

      ard_map_decode u_wr_decode (
          .csr_bank_org (csr_bank_org),
          .csr_two_ranks(csr_two_ranks),
          .csr_map      (csr_map),
          .csr_bl32     (csr_bl32),
          .csr_row_bits (csr_row_bits),
          .dec_addr     ({1'b0, axi_wr_addr[port*ARD_ADDR_W+ARD_LADDR_LSB+:ARD_LADDR_W]}),
          .dec_rank     (map_wr_rank[port]),
          .dec_bank     (map_wr_bank[port*ARD_BANK_W+:ARD_BANK_W]),
          .dec_row      (map_wr_row[port*ARD_ROW_W+:ARD_ROW_W]),
          .dec_col      (map_wr_col[port*ARD_COL_W+:ARD_COL_W])
      );
    end
  endgenerate

  // Compute the capacity exponent
  reg [5:0] cap_exp;
  reg [4:0] row_width;

  always @(*) begin
    if (csr_row_bits < 5'd14) begin
      row_width = 5'd14;
    end else if (csr_row_bits > 5'd18) begin
      row_width = 5'd18;
    end else begin
      row_width = csr_row_bits;
    end
    cap_exp = {1'b0, row_width} + ((csr_bank_org == ARD_ORG_8B) ? 6'd14 : 6'd15) + {5'd0, csr_two_ranks};
  end

  // Register the data limit
  // A full 16 GB space does not fit the limit, so it saturates, which still
  // admits every 33-bit address.
  wire [LIMIT_W:0] cap_bytes = {{LIMIT_W{1'b0}}, 1'b1} << cap_exp;
  wire [LIMIT_W:0] limit_next = csr_ecc_en ? (cap_bytes - (cap_bytes >> 3)) : cap_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_data_limit <= {LIMIT_W{1'b0}};
    end else if (limit_next[LIMIT_W]) begin
      map_data_limit <= {LIMIT_W{1'b1}};
    end else begin
      map_data_limit <= limit_next[LIMIT_W-1:0];
    end
  end

endmodule
