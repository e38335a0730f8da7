// ECC cache line store

module ard_ecc_cache_line (
    clk,
    rst_n,
    csr_ecc_en,
    csr_bl32,
    line_alloc,
    line_clean,
    fill_hit,
    fill_done,
    dp_fill_beat,
    dp_fill_data,
    wchk_hit,
    wchk_byte,
    wchk_byte_odd,
    wchk_en,
    wchk_data,
    wchk_mask,
    line_chk_q,
    line_cvalid_q,
    line_dirty_q,
    line_dirty_any,
    line_full_d
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LBYTES = ARD_ECC_LINE_BYTES;
  localparam LBITS = LBYTES * 8;
  localparam OFS_W = ARD_ECC_OFS_W;
  localparam BEAT_BYTES = ARD_DATA_W / 8;
  localparam BYTE_W = OFS_W - ARD_BEAT_W;

  input clk;
  input rst_n;
  input csr_ecc_en;
  input csr_bl32;

  // Line operations
  input line_alloc;
  input line_clean;

  // Fill data
  input fill_hit;
  input fill_done;
  input [ARD_BEAT_W-1:0] dp_fill_beat;
  input [ARD_DATA_W-1:0] dp_fill_data;

  // Write check bytes
  input wchk_hit;
  input [OFS_W-1:0] wchk_byte;
  input [OFS_W-1:0] wchk_byte_odd;
  input [1:0] wchk_en;
  input [15:0] wchk_data;
  input [LBYTES-1:0] wchk_mask;

  output reg [LBITS-1:0] line_chk_q;
  output reg [LBYTES-1:0] line_cvalid_q;
  output reg [LBYTES-1:0] line_dirty_q;
  output line_dirty_any;
  output line_full_d;

  reg [LBITS-1:0] chk_d;
  reg [LBYTES-1:0] cvalid_d;
  reg [LBYTES-1:0] dirty_d;
  wire [LBYTES-1:0] alloc_cvalid;
  wire [LBYTES-1:0] wchk_add;
  wire keep_full;
  wire alloc_full;

  integer b;

  assign alloc_cvalid = csr_bl32 ? {LBYTES{1'b0}} : {{(LBYTES / 2) {1'b1}}, {(LBYTES / 2) {1'b0}}};
  assign wchk_add = wchk_hit ? wchk_mask : {LBYTES{1'b0}};
  assign line_dirty_any = |line_dirty_q;

  // Compute check bytes, fill bytes first and write check bytes over them
  // Fill bytes land only where no check byte is valid yet.
  always @(*) begin
    for (b = 0; b < LBYTES; b = b + 1) begin
      chk_d[b*8+:8] = line_chk_q[b*8+:8];
      if (fill_hit && dp_fill_beat == b[OFS_W-1:BYTE_W] && !line_cvalid_q[b]) begin
        chk_d[b*8+:8] = dp_fill_data[(b%BEAT_BYTES)*8+:8];
      end
      if (wchk_hit && wchk_en[0] && wchk_byte == b[OFS_W-1:0]) begin
        chk_d[b*8+:8] = wchk_data[7:0];
      end
      if (wchk_hit && wchk_en[1] && wchk_byte_odd == b[OFS_W-1:0]) begin
        chk_d[b*8+:8] = wchk_data[15:8];
      end
    end
  end

  // Compute valid and dirty bytes
  always @(*) begin
    cvalid_d = line_alloc ? alloc_cvalid : line_cvalid_q;
    dirty_d = (line_alloc || line_clean) ? {LBYTES{1'b0}} : line_dirty_q;
    if (fill_hit && fill_done) begin
      cvalid_d = {LBYTES{1'b1}};
    end
    cvalid_d = cvalid_d | wchk_add;
    dirty_d = dirty_d | wchk_add;
  end

  // Judge the full flag before the late allocation select
  // Both outcomes are reduced from early terms, so the allocation only picks one of two bits.
  assign keep_full = &(line_cvalid_q | wchk_add);
  assign alloc_full = &(alloc_cvalid | wchk_add);
  assign line_full_d = (fill_hit && fill_done) || (line_alloc ? alloc_full : keep_full);

  // Update valid and dirty bytes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_cvalid_q <= {LBYTES{1'b0}};
      line_dirty_q <= {LBYTES{1'b0}};
    end else if (!csr_ecc_en) begin
      line_cvalid_q <= {LBYTES{1'b0}};
      line_dirty_q <= {LBYTES{1'b0}};
    end else begin
      line_cvalid_q <= cvalid_d;
      line_dirty_q <= dirty_d;
    end
  end

  // Store check bytes, which need no reset
  always @(posedge clk) begin
    line_chk_q <= chk_d;
  end

endmodule
