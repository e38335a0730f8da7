// Bank timers

module ard_bnk_bank #(
    parameter CNT_W = 10
) (
    input              clk,
    input              rst_n,
    input              sch_col_wr,
    input              sch_col_ap,
    input              col_mwr,
    input              ev_act,
    input              ev_pre,
    input              ev_prea,
    input              ev_refab,
    input              ev_refpb,
    input              ev_col,
    input  [CNT_W-1:0] ld_rcd,
    input  [CNT_W-1:0] ld_rppb,
    input  [CNT_W-1:0] ld_rpab,
    input  [CNT_W-1:0] ld_ras,
    input  [CNT_W-1:0] ld_rc,
    input  [CNT_W-1:0] ld_rdpre,
    input  [CNT_W-1:0] ld_wrpre,
    input  [CNT_W-1:0] ld_ccdmw,
    input  [CNT_W-1:0] ld_rfcab,
    input  [CNT_W-1:0] ld_rfcpb,
    input  [CNT_W-1:0] ap_rppb,
    input  [CNT_W-1:0] ld_rdap,
    input  [CNT_W-1:0] ld_wrap,
    input  [  CNT_W:0] ap_ras_sum,
    input  [  CNT_W:0] ap_rdpre_sum,
    input  [  CNT_W:0] ap_wrpre_sum,
    output             act_zero,
    output             act_near,
    output             pre_zero,
    output             pre_near,
    output             col_zero,
    output             col_near,
    output             mwr_zero
);

  wire [CNT_W-1:0] act_cnt;
  wire [CNT_W-1:0] pre_cnt;
  wire [CNT_W-1:0] col_pre = sch_col_wr ? ld_wrpre : ld_rdpre;

  // An auto-precharge closes the bank when the precharge counter expires, so the next
  // activate may follow tRPpb after that. The sum of the precharge count and tRPpb - 1 is kept
  // in its own counter, loaded and stepped with the precharge counter, so that no add sits in
  // front of the compares. It holds only while the timing set stays, which the sequencer
  // swaps in self-refresh with every precharge counter expired.
  wire pre_load = ev_act || ev_col;
  wire [CNT_W-1:0] pre_val = ev_act ? ld_ras : col_pre;
  wire pre_later = ev_act ? (ld_ras >= pre_cnt) : (col_pre >= pre_cnt);
  reg [CNT_W:0] pre_sum_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_sum_q <= {(CNT_W + 1) {1'b0}};
    end else if (pre_load && pre_later) begin
      pre_sum_q <= ev_act ? ap_ras_sum : sch_col_wr ? ap_wrpre_sum : ap_rdpre_sum;
    end else if (!pre_zero) begin
      pre_sum_q <= pre_sum_q - 1'b1;
    end
  end

  wire [CNT_W:0] pre_ap_sum = pre_sum_q;
  wire [CNT_W-1:0] pre_ap = pre_zero ? ap_rppb :
      pre_ap_sum[CNT_W] ? {CNT_W{1'b1}} : pre_ap_sum[CNT_W-1:0];
  wire wr_first = (ld_wrpre >= pre_cnt);
  wire rd_first = (ld_rdpre >= pre_cnt);
  wire [CNT_W-1:0] ap_act = sch_col_wr ? (wr_first ? ld_wrap : pre_ap) :
      (rd_first ? ld_rdap : pre_ap);

  // Compare every candidate load with the count before the events pick one
  wire later_wrap = (ld_wrap >= act_cnt);
  wire later_rdap = (ld_rdap >= act_cnt);
  wire later_pre_ap = (pre_ap >= act_cnt);
  wire later_ap = sch_col_wr ? (wr_first ? later_wrap : later_pre_ap) :
      (rd_first ? later_rdap : later_pre_ap);
  wire zero_ap = sch_col_wr ? (wr_first ? (ld_wrap == {CNT_W{1'b0}}) : (pre_ap == {CNT_W{1'b0}})) :
      (rd_first ? (ld_rdap == {CNT_W{1'b0}}) : (pre_ap == {CNT_W{1'b0}}));

  // Resolve the event order into one-hot selects. The events come late, so they pick the
  // compared candidates with plain gates rather than through a chain of selects. The timer
  // loads only a later limit, and an event with an earlier one lets it count down as before.
  wire sel_act = ev_act;
  wire sel_pre = ev_pre && !ev_act;
  wire sel_prea = ev_prea && !ev_act && !ev_pre;
  wire sel_refab = ev_refab && !ev_act && !ev_pre && !ev_prea;
  wire sel_refpb = ev_refpb && !ev_act && !ev_pre && !ev_prea && !ev_refab;
  wire sel_ap = ev_col && sch_col_ap && !ev_act && !ev_pre && !ev_prea && !ev_refab && !ev_refpb;
  wire [CNT_W-1:0] act_val = ({CNT_W{sel_act}} & ld_rc) | ({CNT_W{sel_pre}} & ld_rppb) |
      ({CNT_W{sel_prea}} & ld_rpab) | ({CNT_W{sel_refab}} & ld_rfcab) |
      ({CNT_W{sel_refpb}} & ld_rfcpb) | ({CNT_W{sel_ap}} & ap_act);
  wire act_later = (sel_act && (ld_rc >= act_cnt)) || (sel_pre && (ld_rppb >= act_cnt)) ||
      (sel_prea && (ld_rpab >= act_cnt)) || (sel_refab && (ld_rfcab >= act_cnt)) ||
      (sel_refpb && (ld_rfcpb >= act_cnt)) || (sel_ap && later_ap);
  wire act_zero_val = (sel_act && (ld_rc == {CNT_W{1'b0}})) ||
      (sel_pre && (ld_rppb == {CNT_W{1'b0}})) || (sel_prea && (ld_rpab == {CNT_W{1'b0}})) ||
      (sel_refab && (ld_rfcab == {CNT_W{1'b0}})) || (sel_refpb && (ld_rfcpb == {CNT_W{1'b0}})) ||
      (sel_ap && zero_ap);
  wire pre_zero_val = ev_act ? (ld_ras == {CNT_W{1'b0}}) : (col_pre == {CNT_W{1'b0}});
  wire [CNT_W-1:0] unused_col_cnt;
  wire [CNT_W-1:0] unused_mwr_cnt;
  wire unused_mwr_near;

  ard_bnk_tmr #(
      .W(CNT_W)
  ) u_act (
      .clk(clk),
      .rst_n(rst_n),
      .load(act_later),
      .load_val(act_val),
      .load_later(1'b1),
      .load_zero(act_zero_val),
      .cnt(act_cnt),
      .zero(act_zero),
      .near(act_near)
  );

  ard_bnk_tmr #(
      .W(CNT_W)
  ) u_pre (
      .clk(clk),
      .rst_n(rst_n),
      .load(pre_load),
      .load_val(pre_val),
      .load_later(pre_later),
      .load_zero(pre_zero_val),
      .cnt(pre_cnt),
      .zero(pre_zero),
      .near(pre_near)
  );

  ard_bnk_cnt #(
      .W(CNT_W)
  ) u_col (
      .clk(clk),
      .rst_n(rst_n),
      .load(ev_act),
      .load_val(ld_rcd),
      .cnt(unused_col_cnt),
      .zero(col_zero),
      .near(col_near)
  );

  ard_bnk_cnt #(
      .W(CNT_W)
  ) u_mwr (
      .clk(clk),
      .rst_n(rst_n),
      .load(ev_col && col_mwr),
      .load_val(ld_ccdmw),
      .cnt(unused_mwr_cnt),
      .zero(mwr_zero),
      .near(unused_mwr_near)
  );

endmodule
