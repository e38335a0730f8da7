// Timer loads of the bank unit

module ard_bnk_load (
    clk,
    rst_n,
    csr_tim_act,
    csr_bl32,
    ld_rcd,
    ld_rppb,
    ld_rpab,
    ld_ras,
    ld_rc,
    ld_rrdl,
    ld_rrds,
    ld_faw,
    ld_ccdl,
    ld_ccds,
    ld_wtrl,
    ld_wtrs,
    ld_rtw,
    ld_rdpre,
    ld_wrpre,
    ld_ccdmw,
    ld_rkrd,
    ld_rkwr,
    ld_rfcab,
    ld_rfcpb,
    ld_pbr,
    ld_rdlat,
    ld_wrdat,
    ap_rppb,
    ld_xp,
    ld_xsr,
    ld_sr,
    ld_rdap,
    ld_wrap,
    ap_rppb_dec
);

  // Shared definitions, of which each unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "ard_tim_fn.vh"

  localparam CNT_W = 10;
  localparam SUM_W = ARD_TIM_SUM_W;
  localparam [SUM_W-1:0] CNT_MAX = (1 << CNT_W) - 1;

  input clk;
  input rst_n;
  // Only the fields that the timers use are read
  /* verilator lint_off UNUSEDSIGNAL */
  input [ARD_TIM_BUS_W-1:0] csr_tim_act;
  /* verilator lint_on UNUSEDSIGNAL */
  input csr_bl32;
  output reg [CNT_W-1:0] ld_rcd;
  output reg [CNT_W-1:0] ld_rppb;
  output reg [CNT_W-1:0] ld_rpab;
  output reg [CNT_W-1:0] ld_ras;
  output reg [CNT_W-1:0] ld_rc;
  output reg [CNT_W-1:0] ld_rrdl;
  output reg [CNT_W-1:0] ld_rrds;
  output reg [CNT_W-1:0] ld_faw;
  output reg [CNT_W-1:0] ld_ccdl;
  output reg [CNT_W-1:0] ld_ccds;
  output reg [CNT_W-1:0] ld_wtrl;
  output reg [CNT_W-1:0] ld_wtrs;
  output reg [CNT_W-1:0] ld_rtw;
  output reg [CNT_W-1:0] ld_rdpre;
  output reg [CNT_W-1:0] ld_wrpre;
  output reg [CNT_W-1:0] ld_ccdmw;
  output reg [CNT_W-1:0] ld_rkrd;
  output reg [CNT_W-1:0] ld_rkwr;
  output reg [CNT_W-1:0] ld_rfcab;
  output reg [CNT_W-1:0] ld_rfcpb;
  output reg [CNT_W-1:0] ld_pbr;
  output reg [CNT_W-1:0] ld_rdlat;
  output reg [CNT_W-1:0] ld_wrdat;
  output reg [CNT_W-1:0] ap_rppb;
  output reg [CNT_W-1:0] ld_xp;
  output reg [CNT_W-1:0] ld_xsr;
  output reg [CNT_W-1:0] ld_sr;
  output reg [CNT_W-1:0] ld_rdap;
  output reg [CNT_W-1:0] ld_wrap;
  output reg [CNT_W:0] ap_rppb_dec;

  // Convert a gap in cycles to a counter load
  function [CNT_W-1:0] gap_load;
    input [SUM_W-1:0] gap;
    begin
      if (gap == {SUM_W{1'b0}}) gap_load = {CNT_W{1'b0}};
      else if (gap - 1'b1 > CNT_MAX) gap_load = CNT_MAX[CNT_W-1:0];
      else gap_load = gap[CNT_W-1:0] - 1'b1;
    end
  endfunction

  // Add two loads, saturating at the counter maximum
  function [CNT_W-1:0] sum_load;
    input [CNT_W-1:0] first;
    input [CNT_W-1:0] second;
    reg [CNT_W:0] sum;
    begin
      sum = {1'b0, first} + {1'b0, second};
      sum_load = sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];
    end
  endfunction

  // Derive the counter loads from the active timing set
  wire [SUM_W-1:0] burst = csr_bl32 ? 18'd4 : 18'd2;
  wire [SUM_W-1:0] t_ccdl = ard_tim_field(csr_tim_act, ARD_T_CCDL);
  wire [SUM_W-1:0] t_ccds = ard_tim_field(csr_tim_act, ARD_T_CCDS);
  wire [SUM_W-1:0] t_wdlat = ard_tim_field(csr_tim_act, ARD_T_WDLAT);
  wire [CNT_W-1:0] rdpre = gap_load(burst + ard_tim_field(csr_tim_act, ARD_T_RTP));
  wire [CNT_W-1:0] wrpre = gap_load(t_wdlat + burst + ard_tim_field(csr_tim_act, ARD_T_WR));
  wire [CNT_W-1:0] rppb_ap = gap_load(ard_tim_field(csr_tim_act, ARD_T_RPPB) + 18'd1);

  // Register the loads. The auto-precharge sums (column-to-precharge plus tRPpb) are kept here,
  // so that the bank timers only select them. The tRPpb load less one is kept in two's complement
  // on one more bit, so that a bank timer adds it to a running count without a decrement.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_rcd   <= {CNT_W{1'b0}};
      ld_rppb  <= {CNT_W{1'b0}};
      ld_rpab  <= {CNT_W{1'b0}};
      ld_ras   <= {CNT_W{1'b0}};
      ld_rc    <= {CNT_W{1'b0}};
      ld_rrdl  <= {CNT_W{1'b0}};
      ld_rrds  <= {CNT_W{1'b0}};
      ld_faw   <= {CNT_W{1'b0}};
      ld_ccdl  <= {CNT_W{1'b0}};
      ld_ccds  <= {CNT_W{1'b0}};
      ld_wtrl  <= {CNT_W{1'b0}};
      ld_wtrs  <= {CNT_W{1'b0}};
      ld_rtw   <= {CNT_W{1'b0}};
      ld_rdpre <= {CNT_W{1'b0}};
      ld_wrpre <= {CNT_W{1'b0}};
      ld_ccdmw <= {CNT_W{1'b0}};
      ld_rkrd  <= {CNT_W{1'b0}};
      ld_rkwr  <= {CNT_W{1'b0}};
      ld_rfcab <= {CNT_W{1'b0}};
      ld_rfcpb <= {CNT_W{1'b0}};
      ld_pbr   <= {CNT_W{1'b0}};
      ld_rdlat <= {CNT_W{1'b0}};
      ld_wrdat <= {CNT_W{1'b0}};
      ap_rppb  <= {CNT_W{1'b0}};
      ld_xp    <= {CNT_W{1'b0}};
      ld_xsr   <= {CNT_W{1'b0}};
      ld_sr    <= {CNT_W{1'b0}};
      ld_rdap  <= {CNT_W{1'b0}};
      ld_wrap  <= {CNT_W{1'b0}};
      ap_rppb_dec <= {(CNT_W + 1) {1'b0}};
    end else begin
      ld_rcd   <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RCD));
      ld_rppb  <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RPPB));
      ld_rpab  <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RPAB));
      ld_ras   <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RAS));
      ld_rc    <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RC));
      ld_rrdl  <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RRDL));
      ld_rrds  <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RRDS));
      ld_faw   <= gap_load(ard_tim_field(csr_tim_act, ARD_T_FAW));
      ld_ccdl  <= gap_load((t_ccdl > burst) ? t_ccdl : burst);
      ld_ccds  <= gap_load((t_ccds > burst) ? t_ccds : burst);
      ld_wtrl  <= gap_load(t_wdlat + burst + ard_tim_field(csr_tim_act, ARD_T_WTRL));
      ld_wtrs  <= gap_load(t_wdlat + burst + ard_tim_field(csr_tim_act, ARD_T_WTRS));
      ld_rtw   <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RTW));
      ld_rdpre <= rdpre;
      ld_wrpre <= wrpre;
      ld_ccdmw <= gap_load(ard_tim_field(csr_tim_act, ARD_T_CCDMW));
      ld_rkrd  <= gap_load(burst + ard_tim_field(csr_tim_act, ARD_T_RKRD));
      ld_rkwr  <= gap_load(burst + ard_tim_field(csr_tim_act, ARD_T_RKWR));
      ld_rfcab <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RFCAB));
      ld_rfcpb <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RFCPB));
      ld_pbr   <= gap_load(ard_tim_field(csr_tim_act, ARD_T_PBR2PBR));
      ld_rdlat <= gap_load(ard_tim_field(csr_tim_act, ARD_T_RDLAT) + burst);
      ld_wrdat <= gap_load(t_wdlat + burst);
      ap_rppb  <= rppb_ap;
      ld_xp    <= gap_load(ard_tim_field(csr_tim_act, ARD_T_XP));
      ld_xsr   <= gap_load(ard_tim_field(csr_tim_act, ARD_T_XSR));
      ld_sr    <= gap_load(ard_tim_field(csr_tim_act, ARD_T_SR));
      ld_rdap  <= sum_load(rdpre, rppb_ap);
      ld_wrap  <= sum_load(wrpre, rppb_ap);
      ap_rppb_dec <= {1'b0, rppb_ap} - 1'b1;
    end
  end

endmodule
