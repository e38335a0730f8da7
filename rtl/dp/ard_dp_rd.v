// Read data routing

module ard_dp_rd (
    input              clk,
    input              rst_n,
    input              phy_rd_beat_valid,
    input      [127:0] phy_rd_beat_data,
    input      [  8:0] phy_rd_beat_tag,
    input      [  1:0] phy_rd_beat_idx,
    input              phy_rd_beat_err,
    output reg         dp_rb_wr_valid,
    output reg [  6:0] dp_rb_wr_line,
    output reg [  1:0] dp_rb_wr_beat,
    output reg [127:0] dp_rb_wr_data,
    output reg         dp_rb_wr_err,
    output reg         dp_rd_cycle
);

  // Only the tag layout of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [ARD_TAG_KIND_W-1:0] rd_tag_kind;
  wire rd_to_port;

  // Route port reads to the return buffer
  assign rd_tag_kind = phy_rd_beat_tag[ARD_TAG_W-1:ARD_RBL_W];
  assign rd_to_port  = phy_rd_beat_valid && (rd_tag_kind == ARD_TAG_PORT);

  // Decode stage. Port data passes undecoded because check bytes travel with the tag only once
  // the ECC cache exists. Fill and internal beats are dropped until their consumers exist.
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
    dp_rb_wr_data <= phy_rd_beat_data;
    dp_rb_wr_err  <= phy_rd_beat_err;
  end

endmodule
