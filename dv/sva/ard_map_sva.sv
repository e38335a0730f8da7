// Address map checker

module ard_map_sva (
    input         clk,
    input         rst_n,
    input [  1:0] csr_bank_org,
    input         csr_two_ranks,
    input         csr_bl32,
    input [  4:0] csr_row_bits,
    input         csr_ecc_en,
    input [  7:0] map_rd_rank,
    input [ 31:0] map_rd_bank,
    input [143:0] map_rd_row,
    input [ 47:0] map_rd_col,
    input [  7:0] map_wr_rank,
    input [ 31:0] map_wr_bank,
    input [143:0] map_wr_row,
    input [ 47:0] map_wr_col,
    input [ 27:0] ecc_ird_laddr,
    input         ecc_ird_eline,
    input [ 27:0] map_ird_laddr,
    input         map_ird_rank,
    input [  3:0] map_ird_bank,
    input [ 17:0] map_ird_row,
    input         map_iwr_rank,
    input [  3:0] map_iwr_bank,
    input [ 17:0] map_iwr_row,
    input [ 33:0] map_data_limit
);

  wire [5:0] cap_exp = 6'(csr_row_bits) + ((csr_bank_org == 2'd0) ? 6'd14 : 6'd15) + 6'(csr_two_ranks);
  wire [34:0] cap_bytes = 35'd1 << cap_exp;
  wire [34:0] limit_full = csr_ecc_en ? cap_bytes - (cap_bytes >> 3) : cap_bytes;
  wire [33:0] limit_expect = limit_full[34] ? 34'h3_ffff_ffff : limit_full[33:0];
  wire config_legal = (csr_row_bits >= 5'd14) && (csr_row_bits <= 5'd18) && (csr_bank_org != 2'd3);
  wire [17:0] row_mask = ~(18'h3ffff << csr_row_bits);

  // Check the registered limit one cycle after a steady configuration
  logic [9:0] config_q;
  always @(posedge clk)
    config_q <= {
      csr_bank_org, csr_two_ranks, csr_bl32, csr_row_bits, csr_ecc_en
    };

  a_limit :
  assert property (@(posedge clk) disable iff (!rst_n) config_legal && $past(
      rst_n
  ) && config_q ==
      {csr_bank_org, csr_two_ranks, csr_bl32, csr_row_bits, csr_ecc_en} |=> map_data_limit == $past(
      limit_expect
  ));

  // Check the internal decode ranges
  a_int_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_bank_org == 2'd0 |-> !map_ird_bank[3] && !map_iwr_bank[3]);
  a_int_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    config_legal |-> ((map_ird_row | map_iwr_row) & ~row_mask) == 18'd0);
  a_int_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !csr_two_ranks |-> !map_ird_rank && !map_iwr_rank);

  // Keep the ECC line of every data line inside the check region
  wire [34:0] ecc_line_low = {2'd0, map_ird_laddr, 5'd0};
  wire [34:0] ecc_data_bytes = {2'd0, ecc_ird_laddr, 5'd0};
  wire [34:0] ecc_region_low = limit_full & 35'h1_ffff_ffff;
  a_ecc_line_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    config_legal && csr_ecc_en && ecc_ird_eline && ecc_data_bytes < limit_full |->
      ecc_line_low >= ecc_region_low && (!csr_bl32 || !map_ird_laddr[0]));

  genvar port;
  generate
    for (port = 0; port < 8; port = port + 1) begin : g_port
      a_rd_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
        csr_bank_org == 2'd0 |-> !map_rd_bank[port*4+3]);
      a_wr_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
        csr_bank_org == 2'd0 |-> !map_wr_bank[port*4+3]);
      a_rd_row :
      assert property (@(posedge clk) disable iff (!rst_n)
        config_legal |-> (map_rd_row[port*18+:18] & ~row_mask) == 18'd0);
      a_wr_row :
      assert property (@(posedge clk) disable iff (!rst_n)
        config_legal |-> (map_wr_row[port*18+:18] & ~row_mask) == 18'd0);
      a_rd_rank :
      assert property (@(posedge clk) disable iff (!rst_n) !csr_two_ranks |-> !map_rd_rank[port]);
      a_wr_rank :
      assert property (@(posedge clk) disable iff (!rst_n) !csr_two_ranks |-> !map_wr_rank[port]);
      a_rd_col :
      assert property (@(posedge clk) disable iff (!rst_n) csr_bl32 |-> !map_rd_col[port*6]);
      a_wr_col :
      assert property (@(posedge clk) disable iff (!rst_n) csr_bl32 |-> !map_wr_col[port*6]);
    end
  endgenerate

endmodule

bind ard_map ard_map_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .csr_bank_org  (csr_bank_org),
    .csr_two_ranks (csr_two_ranks),
    .csr_bl32      (csr_bl32),
    .csr_row_bits  (csr_row_bits),
    .csr_ecc_en    (csr_ecc_en),
    .map_rd_rank   (map_rd_rank),
    .map_rd_bank   (map_rd_bank),
    .map_rd_row    (map_rd_row),
    .map_rd_col    (map_rd_col),
    .map_wr_rank   (map_wr_rank),
    .map_wr_bank   (map_wr_bank),
    .map_wr_row    (map_wr_row),
    .map_wr_col    (map_wr_col),
    .ecc_ird_laddr (ecc_ird_laddr),
    .ecc_ird_eline (ecc_ird_eline),
    .map_ird_laddr (map_ird_laddr),
    .map_ird_rank(map_ird_rank),
    .map_ird_bank(map_ird_bank),
    .map_ird_row(map_ird_row),
    .map_iwr_rank(map_iwr_rank),
    .map_iwr_bank(map_iwr_bank),
    .map_iwr_row(map_iwr_row),
    .map_data_limit(map_data_limit)
);
