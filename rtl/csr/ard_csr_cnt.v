// Performance counters

module ard_csr_cnt (
    input             clk,
    input             rst_n,
    input             cnt_clear,
    input             cnt_freeze,
    input             cnt_lo_read,
    input             phy_wr_valid,
    input             dp_rd_cycle,
    output reg [31:0] cnt_total_lo_q,
    output reg [31:0] cnt_total_hi_snap_q,
    output reg [31:0] cnt_rd_data_q,
    output reg [31:0] cnt_wr_data_q
);

  reg [31:0] cnt_total_hi_q;
  reg cnt_total_lo_max_q;
  wire cnt_run;

  assign cnt_run = !cnt_freeze;

  // Total cycles. The upper word steps on the same edge as the lower word wraps, from a flag
  // kept one cycle ahead, so no 64-bit carry chain is needed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_total_lo_q     <= 32'd0;
      cnt_total_hi_q     <= 32'd0;
      cnt_total_lo_max_q <= 1'b0;
    end else if (cnt_clear) begin
      cnt_total_lo_q     <= 32'd0;
      cnt_total_hi_q     <= 32'd0;
      cnt_total_lo_max_q <= 1'b0;
    end else if (cnt_run) begin
      cnt_total_lo_q     <= cnt_total_lo_q + 1'b1;
      cnt_total_lo_max_q <= (cnt_total_lo_q == 32'hFFFF_FFFE);
      if (cnt_total_lo_max_q) begin
        cnt_total_hi_q <= cnt_total_hi_q + 1'b1;
      end
    end
  end

  // Capture the upper word when the lower word is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_total_hi_snap_q <= 32'd0;
    end else if (cnt_lo_read) begin
      cnt_total_hi_snap_q <= cnt_total_hi_q;
    end
  end

  // Data cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rd_data_q <= 32'd0;
      cnt_wr_data_q <= 32'd0;
    end else if (cnt_clear) begin
      cnt_rd_data_q <= 32'd0;
      cnt_wr_data_q <= 32'd0;
    end else if (cnt_run) begin
      if (dp_rd_cycle) begin
        cnt_rd_data_q <= cnt_rd_data_q + 1'b1;
      end
      if (phy_wr_valid) begin
        cnt_wr_data_q <= cnt_wr_data_q + 1'b1;
      end
    end
  end

endmodule
