// Burst check against the protocol and the data limit

module ard_axi_burst_chk (
    input  [32:0] burst_addr,
    input  [ 7:0] burst_len,
    input  [ 2:0] burst_size,
    input  [ 1:0] burst_type,
    input  [33:0] map_data_limit,
    input  [11:0] span_low_mask,
    input  [12:0] span_len,
    output [ 1:0] burst_resp,
    output        burst_wrap,
    output [11:0] burst_wmask,
    output [12:0] burst_last_lo
);

  // Only part of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // One page-offset add, so the check fits one cycle
  wire [11:0] burst_aligned = burst_addr[11:0] & ~span_low_mask;
  assign burst_last_lo = ({1'b0, burst_aligned} + span_len) | {1'b0, span_low_mask};
  wire burst_len_wrap_ok = (burst_len == 8'd1) || (burst_len == 8'd3) || (burst_len == 8'd7) ||
      (burst_len == 8'd15);

  // Highest byte the burst touches. An INCR burst stays in its 4 KB page, so its top is compared
  // with the limit page by page and only the low part waits on the add.
  wire [33:0] burst_top_wrap = {1'b0, burst_addr | {21'd0, burst_wmask}};
  wire [21:0] burst_page = {1'b0, burst_addr[32:12]};
  wire burst_page_above = burst_page > map_data_limit[33:12];
  wire burst_page_same = burst_page == map_data_limit[33:12];
  wire burst_incr_past = burst_page_above ||
      (burst_page_same && (burst_last_lo[11:0] >= map_data_limit[11:0]));
  wire burst_wrap_past = burst_top_wrap >= map_data_limit;

  // Protocol errors answer SLVERR, addresses past the limit DECERR
  wire burst_slverr = (burst_type != ARD_AXI_INCR && burst_type != ARD_AXI_WRAP) ||
      (burst_size > 3'd4) || (!burst_wrap && burst_last_lo[12]) ||
      (burst_wrap && (!burst_len_wrap_ok || (burst_addr[11:0] != burst_aligned)));
  wire burst_decerr = burst_wrap ? burst_wrap_past : burst_incr_past;

  assign burst_resp = burst_slverr ? ARD_RESP_SLVERR :
      (burst_decerr ? ARD_RESP_DECERR : ARD_RESP_OKAY);
  assign burst_wrap = (burst_type == ARD_AXI_WRAP);

  // Wrap lengths are one less than a power of two
  assign burst_wmask = span_len[11:0] | span_low_mask;

endmodule
