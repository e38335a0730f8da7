// ECC write-back buffers

module ard_ecc_cache_wbb (
    clk,
    rst_n,
    csr_ecc_en,
    wb_copy,
    wb_copy_buf,
    wb_copy_rt,
    wb_copy_line,
    wb_copy_laddr,
    wb_copy_mask,
    wb_copy_data,
    wbb_busy_q,
    wb_req_valid,
    wb_req_buf,
    wb_req_laddr,
    wb_req_mask,
    wb_req_rt,
    wb_req_ready,
    wb_rd_last,
    dp_ecc_wb_rd_buf,
    dp_ecc_wb_rd_beat,
    ecc_wb_rd_data,
    wri_buf,
    wri_wb_line
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = ARD_ECC_LINE_W;
  localparam LBYTES = ARD_ECC_LINE_BYTES;
  localparam LBITS = LBYTES * 8;
  localparam WB_N = ARD_ECC_WB_N;
  localparam WB_W = ARD_ECC_WB_W;

  input clk;
  input rst_n;
  input csr_ecc_en;

  // Line copy
  input wb_copy;
  input [WB_W-1:0] wb_copy_buf;
  input wb_copy_rt;
  input [LINE_W-1:0] wb_copy_line;
  input [ARD_LADDR_W-1:0] wb_copy_laddr;
  input [LBYTES-1:0] wb_copy_mask;
  input [LBITS-1:0] wb_copy_data;
  output reg [WB_N-1:0] wbb_busy_q;

  // Write-back request
  output wb_req_valid;
  output reg [WB_W-1:0] wb_req_buf;
  output reg [ARD_LADDR_W-1:0] wb_req_laddr;
  output reg [ARD_MASK_W-1:0] wb_req_mask;
  output reg wb_req_rt;
  input wb_req_ready;

  // Data read and WR issue
  input wb_rd_last;
  input [WB_W-1:0] dp_ecc_wb_rd_buf;
  input [ARD_BEAT_W-1:0] dp_ecc_wb_rd_beat;
  output reg [ARD_DATA_W-1:0] ecc_wb_rd_data;
  input [WB_W-1:0] wri_buf;
  output [LINE_W-1:0] wri_wb_line;

  reg [WB_N-1:0] wbb_req_q;
  reg [WB_N-1:0] wbb_rt_q;
  reg [LINE_W-1:0] wbb_line_q[0:WB_N-1];
  reg [ARD_LADDR_W-1:0] wbb_eaddr_q[0:WB_N-1];
  reg [LBITS-1:0] wbb_data_q[0:WB_N-1];
  reg [LBYTES-1:0] wbb_mask_q[0:WB_N-1];
  reg [WB_W-1:0] wb_pick;

  integer i;

  // Offer the lower waiting buffer first
  assign wb_req_valid = |wbb_req_q;

  always @(*) begin
    wb_pick = wbb_req_q[0] ? 1'b0 : 1'b1;
    wb_req_buf = wb_pick;
    wb_req_laddr = wbb_eaddr_q[wb_pick];
    wb_req_mask = wbb_mask_q[wb_pick];
    wb_req_rt = wbb_rt_q[wb_pick];
  end

  assign wri_wb_line = wbb_line_q[wri_buf];

  // Copy a line into a buffer and hand it out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_busy_q <= {WB_N{1'b0}};
      wbb_req_q <= {WB_N{1'b0}};
      wbb_rt_q <= {WB_N{1'b0}};
      for (i = 0; i < WB_N; i = i + 1) begin
        wbb_line_q[i] <= {LINE_W{1'b0}};
        wbb_eaddr_q[i] <= {ARD_LADDR_W{1'b0}};
        wbb_mask_q[i] <= {LBYTES{1'b0}};
      end
    end else if (!csr_ecc_en) begin
      wbb_busy_q <= {WB_N{1'b0}};
      wbb_req_q <= {WB_N{1'b0}};
    end else begin
      for (i = 0; i < WB_N; i = i + 1) begin
        if (wb_copy && wb_copy_buf == i[WB_W-1:0]) begin
          wbb_busy_q[i] <= 1'b1;
          wbb_req_q[i] <= 1'b1;
          wbb_rt_q[i] <= wb_copy_rt;
          wbb_line_q[i] <= wb_copy_line;
          wbb_eaddr_q[i] <= wb_copy_laddr;
          wbb_mask_q[i] <= wb_copy_mask;
        end else begin
          if (wb_req_valid && wb_req_ready && wb_pick == i[WB_W-1:0]) begin
            wbb_req_q[i] <= 1'b0;
          end
          if (wb_rd_last && dp_ecc_wb_rd_buf == i[WB_W-1:0]) begin
            wbb_busy_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Hold the copied check bytes, which need no reset
  always @(posedge clk) begin
    for (i = 0; i < WB_N; i = i + 1) begin
      if (wb_copy && wb_copy_buf == i[WB_W-1:0]) begin
        wbb_data_q[i] <= wb_copy_data;
      end
    end
    ecc_wb_rd_data <= wbb_data_q[dp_ecc_wb_rd_buf][dp_ecc_wb_rd_beat*ARD_DATA_W+:ARD_DATA_W];
  end

endmodule
