// Data path checks

module ard_dp_sva (
    input        clk,
    input        rst_n,
    input        bnk_wr_issue_valid,
    input        csr_bl32,
    input [15:0] dp_wdlat,
    input        dp_wb_rd_en,
    input [ 1:0] dp_wb_rd_beat,
    input        dp_wbl_free_valid,
    input        dp_wr_valid,
    input        phy_rd_beat_valid,
    input [ 8:0] phy_rd_beat_tag,
    input        dp_rb_wr_valid,
    input        sched_full,
    input        sched_head_due,
    input        eng_busy
);

  localparam DUE_W = 64;

  // Beats expected on dp_wr, bit j for j cycles from now
  reg  [DUE_W-1:0] due_q;
  wire [DUE_W-1:0] due_beats;

  assign due_beats = csr_bl32 ? 64'hF : 64'h3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= {DUE_W{1'b0}};
    end else begin
      due_q <= (due_q >> 1) | (bnk_wr_issue_valid ? (due_beats << (dp_wdlat - 16'd1)) : {DUE_W{1'b0}});
    end
  end

  // Write issue rules
  a_issue_gap :
  assert property (@(posedge clk) disable iff (!rst_n) bnk_wr_issue_valid |=> !bnk_wr_issue_valid)
  else $error("ard_dp: writes issued closer than one burst");

  a_issue_gap_bl32 :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnk_wr_issue_valid && csr_bl32 |=> !bnk_wr_issue_valid [* 3])
  else $error("ard_dp: BL32 writes issued closer than four cycles");

  a_wdlat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnk_wr_issue_valid |-> (dp_wdlat >= 16'd4) && (dp_wdlat <= 16'd17))
  else $error("ard_dp: write latency %0d outside 4..17", dp_wdlat);

  // Schedule FIFO
  a_sched_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) bnk_wr_issue_valid |-> !sched_full)
  else $error("ard_dp: schedule FIFO overflow");

  a_head_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) sched_head_due |-> !eng_busy)
  else $error("ard_dp: write fetch started late");

  // Write beats on their exact cycles
  a_wr_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) dp_wr_valid == due_q[0])
  else $error("ard_dp: write beat %0s its cycle", dp_wr_valid ? "off" : "missing on");

  a_wr_after_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) dp_wb_rd_en |=> ##1 dp_wr_valid)
  else $error("ard_dp: fetched beat not presented");

  a_free_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) dp_wbl_free_valid |-> $past(
      dp_wb_rd_en
  ) && ($past(
      dp_wb_rd_beat
  ) == (csr_bl32 ? 2'd3 : 2'd1)))
  else $error("ard_dp: line freed before its last beat was read");

  // Read routing
  a_rb_from_port_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_rd_beat_valid && (phy_rd_beat_tag[8:7] == 2'd0) |=> dp_rb_wr_valid)
  else $error("ard_dp: port read beat lost");

  a_rb_only_port_beat :
  assert property (@(posedge clk) disable iff (!rst_n) dp_rb_wr_valid |-> $past(
      phy_rd_beat_valid && (phy_rd_beat_tag[8:7] == 2'd0)
  ))
  else $error("ard_dp: return-buffer write without a port read beat");

endmodule

bind ard_dp ard_dp_sva u_dp_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .bnk_wr_issue_valid(bnk_wr_issue_valid),
    .csr_bl32          (csr_bl32),
    .dp_wdlat          (csr_tim_act[29*16+:16]),
    .dp_wb_rd_en       (dp_wb_rd_en),
    .dp_wb_rd_beat     (dp_wb_rd_beat),
    .dp_wbl_free_valid (dp_wbl_free_valid),
    .dp_wr_valid       (dp_wr_valid),
    .phy_rd_beat_valid (phy_rd_beat_valid),
    .phy_rd_beat_tag   (phy_rd_beat_tag),
    .dp_rb_wr_valid    (dp_rb_wr_valid),
    .sched_full        (u_wr.sched_full),
    .sched_head_due    (u_wr.sched_head_due),
    .eng_busy          (u_wr.eng_busy_q)
);
