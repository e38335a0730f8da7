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
    input      [    27:0] ecc_ird_laddr,
    input      [    27:0] ecc_iwr_laddr,
    input                 ecc_ird_eline,
    input                 ecc_iwr_eline,
    output     [     7:0] map_rd_rank,
    output     [ 8*4-1:0] map_rd_bank,
    output     [8*18-1:0] map_rd_row,
    output     [ 8*6-1:0] map_rd_col,
    output     [     7:0] map_wr_rank,
    output     [ 8*4-1:0] map_wr_bank,
    output     [8*18-1:0] map_wr_row,
    output     [ 8*6-1:0] map_wr_col,
    output     [    27:0] map_ird_laddr,
    output                map_ird_rank,
    output     [     3:0] map_ird_bank,
    output     [    17:0] map_ird_row,
    output     [     5:0] map_ird_col,
    output     [    27:0] map_iwr_laddr,
    output                map_iwr_rank,
    output     [     3:0] map_iwr_bank,
    output     [    17:0] map_iwr_row,
    output     [     5:0] map_iwr_col,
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

  // Find the ECC access that holds each internal line's check bytes
  wire [28:0] ird_eline_addr;
  wire [28:0] iwr_eline_addr;
  wire [28:0] ird_addr;
  wire [28:0] iwr_addr;

  ard_map_ecc_addr u_ird_ecc_addr (
      .csr_bank_org (csr_bank_org),
      .csr_two_ranks(csr_two_ranks),
      .csr_bl32     (csr_bl32),
      .csr_row_bits (csr_row_bits),
      .ecc_data_addr(ecc_ird_laddr[27:3]),
      .ecc_line_addr(ird_eline_addr)
  );

  ard_map_ecc_addr u_iwr_ecc_addr (
      .csr_bank_org (csr_bank_org),
      .csr_two_ranks(csr_two_ranks),
      .csr_bl32     (csr_bl32),
      .csr_row_bits (csr_row_bits),
      .ecc_data_addr(ecc_iwr_laddr[27:3]),
      .ecc_line_addr(iwr_eline_addr)
  );

  assign ird_addr = ecc_ird_eline ? ird_eline_addr : {1'b0, ecc_ird_laddr};
  assign iwr_addr = ecc_iwr_eline ? iwr_eline_addr : {1'b0, ecc_iwr_laddr};

  // Queues compare bits 32:5 and tell ECC lines apart by their kind
  assign map_ird_laddr = ird_addr[ARD_LADDR_W-1:0];
  assign map_iwr_laddr = iwr_addr[ARD_LADDR_W-1:0];

  // Decode internal traffic over the full 34-bit space
  ard_map_decode u_ird_decode (
      .csr_bank_org (csr_bank_org),
      .csr_two_ranks(csr_two_ranks),
      .csr_map      (csr_map),
      .csr_bl32     (csr_bl32),
      .csr_row_bits (csr_row_bits),
      .dec_addr     (ird_addr),
      .dec_rank     (map_ird_rank),
      .dec_bank     (map_ird_bank),
      .dec_row      (map_ird_row),
      .dec_col      (map_ird_col)
  );

  ard_map_decode u_iwr_decode (
      .csr_bank_org (csr_bank_org),
      .csr_two_ranks(csr_two_ranks),
      .csr_map      (csr_map),
      .csr_bl32     (csr_bl32),
      .csr_row_bits (csr_row_bits),
      .dec_addr     (iwr_addr),
      .dec_rank     (map_iwr_rank),
      .dec_bank     (map_iwr_bank),
      .dec_row      (map_iwr_row),
      .dec_col      (map_iwr_col)
  );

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
