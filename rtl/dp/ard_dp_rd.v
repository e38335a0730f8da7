// Read data decode and routing

module ard_dp_rd (
    input              clk,
    input              rst_n,
    input              csr_ecc_en,
    input              csr_bl32,
    input              phy_rd_beat_valid,
    input      [127:0] phy_rd_beat_data,
    input      [  8:0] phy_rd_beat_tag,
    input      [  1:0] phy_rd_beat_idx,
    input              phy_rd_beat_err,
    // Check bytes captured at RD issue
    // Only the head is read here; the FIFO status is checked by the bound assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input              ecc_chk_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input      [ 63:0] ecc_chk_data,
    input      [ 27:0] ecc_chk_laddr,
    input      [  2:0] ecc_chk_port,
    output             dp_chk_pop,
    // Return buffer
    output reg         dp_rb_wr_valid,
    output reg [  6:0] dp_rb_wr_line,
    output reg [  1:0] dp_rb_wr_beat,
    output reg [127:0] dp_rb_wr_data,
    output reg         dp_rb_wr_err,
    output reg         dp_rd_cycle,
    // ECC cache fill
    output reg         dp_fill_valid,
    output reg [  3:0] dp_fill_line,
    output reg [  1:0] dp_fill_beat,
    output reg [127:0] dp_fill_data,
    output reg         dp_fill_err,
    // Decoded internal beats: scrub buffer and RMW merge
    output reg         dp_int_valid,
    output reg         dp_int_scrub,
    output reg [  4:0] dp_int_idx,
    output reg [  1:0] dp_int_beat,
    output reg         dp_int_last,
    output reg [127:0] dp_int_data,
    output reg [  1:0] dp_int_ce,
    output reg [  1:0] dp_int_ue,
    // Error log events
    output reg [  1:0] dp_err_valid,
    output reg [  1:0] dp_err_ue,
    output reg [ 15:0] dp_err_syndrome,
    output reg [ 28:0] dp_err_beat_addr,
    output reg [  2:0] dp_err_port,
    output reg [  1:0] dp_err_src
);

  // Only the tag layout and log source codes of the shared sets are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  `include "ard_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORDS = ARD_DATA_W / 64;

  genvar lane;

  wire [ARD_TAG_KIND_W-1:0] rd_tag_kind;
  wire rd_to_port;
  wire rd_first;
  wire rd_last;
  wire rd_decoded;

  // Check bytes of the burst, held after beat 0
  reg [63:0] chk_hold_q;
  reg [ARD_LADDR_W-1:0] chk_laddr_hold_q;
  reg [ARD_PORT_W-1:0] chk_port_hold_q;
  wire [63:0] chk_bytes;
  wire [ARD_LADDR_W-1:0] chk_laddr;
  wire [ARD_PORT_W-1:0] chk_port;

  // Decoder results per word lane
  wire [ARD_DATA_W-1:0] dec_data;
  wire [8*WORDS-1:0] dec_syndrome;
  wire [WORDS-1:0] dec_ce;
  wire [WORDS-1:0] dec_ue;

  // Classify the beat
  assign rd_tag_kind = phy_rd_beat_tag[ARD_TAG_W-1:ARD_RBL_W];
  assign rd_to_port = phy_rd_beat_valid && (rd_tag_kind == ARD_TAG_PORT);
  assign rd_first = (phy_rd_beat_idx == 2'd0);
  assign rd_last = (phy_rd_beat_idx == (csr_bl32 ? 2'd3 : 2'd1));
  assign rd_decoded = (rd_tag_kind == ARD_TAG_PORT) || (rd_tag_kind == ARD_TAG_INTERNAL);

  // Pop the check bytes with beat 0 of every burst
  assign dp_chk_pop = csr_ecc_en && phy_rd_beat_valid && rd_first;

  always @(posedge clk) begin
    if (dp_chk_pop) begin
      chk_hold_q       <= ecc_chk_data;
      chk_laddr_hold_q <= ecc_chk_laddr;
      chk_port_hold_q  <= ecc_chk_port;
    end
  end

  assign chk_bytes = rd_first ? ecc_chk_data : chk_hold_q;
  assign chk_laddr = rd_first ? ecc_chk_laddr : chk_laddr_hold_q;
  assign chk_port  = rd_first ? ecc_chk_port : chk_port_hold_q;

  // Decode both words of the beat
  generate
    for (lane = 0; lane < WORDS; lane = lane + 1) begin : g_dec
      ard_ecc_dec u_dec (
          .dec_data         (phy_rd_beat_data[lane*64+:64]),
          .dec_check        (chk_bytes[{phy_rd_beat_idx, 1'b0, 3'b000}+lane*8+:8]),
          .dec_data_fixed   (dec_data[lane*64+:64]),
          .dec_syndrome     (dec_syndrome[lane*8+:8]),
          .dec_corrected    (dec_ce[lane]),
          .dec_uncorrectable(dec_ue[lane])
      );
    end
  endgenerate

  // Return-buffer stage. With ECC off the raw beat passes through unchanged.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_rb_wr_valid <= 1'b0;
      dp_rd_cycle    <= 1'b0;
    end else begin
      dp_rb_wr_valid <= rd_to_port;
      dp_rd_cycle    <= phy_rd_beat_valid && !phy_rd_beat_err;
    end
  end

  always @(posedge clk) begin
    dp_rb_wr_line <= phy_rd_beat_tag[ARD_RBL_W-1:0];
    dp_rb_wr_beat <= phy_rd_beat_idx;
    dp_rb_wr_data <= csr_ecc_en ? dec_data : phy_rd_beat_data;
    dp_rb_wr_err  <= phy_rd_beat_err || (csr_ecc_en && |dec_ue);
  end

  // Fill beats go to the cache undecoded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_fill_valid <= 1'b0;
      dp_int_valid  <= 1'b0;
    end else begin
      dp_fill_valid <= csr_ecc_en && phy_rd_beat_valid && (rd_tag_kind == ARD_TAG_ECCFILL);
      dp_int_valid  <= csr_ecc_en && phy_rd_beat_valid && (rd_tag_kind == ARD_TAG_INTERNAL);
    end
  end

  always @(posedge clk) begin
    dp_fill_line <= phy_rd_beat_tag[ARD_ECC_LINE_W-1:0];
    dp_fill_beat <= phy_rd_beat_idx;
    dp_fill_data <= phy_rd_beat_data;
    dp_fill_err  <= phy_rd_beat_err;
  end

  // Internal beats, a PHY error counting as uncorrectable in both words
  always @(posedge clk) begin
    dp_int_scrub <= phy_rd_beat_tag[ARD_TAG_SCRUB_BIT];
    dp_int_idx   <= phy_rd_beat_tag[ARD_WQ_W-1:0];
    dp_int_beat  <= phy_rd_beat_idx;
    dp_int_last  <= rd_last;
    dp_int_data  <= dec_data;
    dp_int_ce    <= phy_rd_beat_err ? {WORDS{1'b0}} : dec_ce;
    dp_int_ue    <= phy_rd_beat_err ? {WORDS{1'b1}} : dec_ue;
  end

  // Log corrected and uncorrectable words of decoded reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_err_valid <= {WORDS{1'b0}};
    end else begin
      dp_err_valid <= (csr_ecc_en && phy_rd_beat_valid && !phy_rd_beat_err && rd_decoded) ?
          (dec_ce | dec_ue) : {WORDS{1'b0}};
    end
  end

  always @(posedge clk) begin
    dp_err_ue <= dec_ue;
    dp_err_syndrome <= dec_syndrome;
    dp_err_beat_addr <= {
      chk_laddr[ARD_LADDR_W-1:1], chk_laddr[0] | phy_rd_beat_idx[1], phy_rd_beat_idx[0]
    };
    dp_err_port <= (rd_tag_kind == ARD_TAG_PORT) ? chk_port : {ARD_PORT_W{1'b0}};
    if (rd_tag_kind == ARD_TAG_PORT) begin
      dp_err_src <= ARD_ERR_SRC_PORT;
    end else if (phy_rd_beat_tag[ARD_TAG_SCRUB_BIT]) begin
      dp_err_src <= ARD_ERR_SRC_SCRUB;
    end else begin
      dp_err_src <= ARD_ERR_SRC_RMW;
    end
  end

endmodule
