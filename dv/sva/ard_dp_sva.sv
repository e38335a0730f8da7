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
    input        eng_busy,
    // ECC paths
    input        csr_ecc_en,
    input        ecc_chk_valid,
    input        dp_chk_pop,
    input        phy_rd_beat_err,
    input [ 1:0] phy_rd_beat_idx,
    input        dp_rb_wr_err,
    input        dp_ecc_wb_rd_en,
    input        dp_scrub_buf_rd_en,
    input        dp_wchk_valid,
    input        dp_fill_valid,
    input [ 1:0] dp_err_valid,
    input        dp_int_valid,
    input        dp_wb_wr_valid,
    input        dp_rmw_done_valid,
    input        dp_scrub_rd_done,
    input        rmw_in_valid,
    input [ 3:0] rmw_fifo_wr_ptr,
    input [ 3:0] rmw_fifo_rd_ptr,
    input        data_valid_s1,
    input [ 1:0] data_src_s1,
    input [15:0] dp_wr_mask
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

  // ECC off leaves every ECC path idle
  a_ecc_off_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !csr_ecc_en |-> !dp_chk_pop && !dp_fill_valid && !dp_wchk_valid && (dp_err_valid == 2'b00) &&
      !dp_int_valid && !dp_ecc_wb_rd_en && !dp_scrub_buf_rd_en && !dp_scrub_rd_done && !dp_rmw_done_valid)
  else $error("ard_dp: ECC path active with ECC off");

  a_ecc_off_raw_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      !csr_ecc_en && $past(!csr_ecc_en) && dp_rb_wr_valid |-> dp_rb_wr_err == $past(phy_rd_beat_err))
  else $error("ard_dp: return error changed with ECC off");

  // Check bytes come from a FIFO entry pushed at RD issue
  a_chk_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) dp_chk_pop |-> ecc_chk_valid)
  else $error("ard_dp: check-byte FIFO popped while empty");

  a_chk_pop_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_ecc_en && phy_rd_beat_valid |-> dp_chk_pop == (phy_rd_beat_idx == 2'd0))
  else $error("ard_dp: check-byte pop not on beat 0");

  // One write source read per cycle, each followed by its beat
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({dp_wb_rd_en, dp_ecc_wb_rd_en, dp_scrub_buf_rd_en}))
  else $error("ard_dp: two write sources read in one cycle");

  a_src_fetch_presented :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ecc_wb_rd_en || dp_scrub_buf_rd_en |=> ##1 dp_wr_valid)
  else $error("ard_dp: internal write beat not presented");

  a_wchk_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) dp_wchk_valid |-> dp_wr_valid)
  else $error("ard_dp: check bytes without a write beat");

  // With ECC on a data word is written whole or not at all
  a_ecc_word_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid_s1 && csr_ecc_en && (data_src_s1 != 2'd1) |=>
      (dp_wr_mask[7:0] == 8'h00 || dp_wr_mask[7:0] == 8'hFF) &&
      (dp_wr_mask[15:8] == 8'h00 || dp_wr_mask[15:8] == 8'hFF))
  else $error("ard_dp: part of a word written with ECC on");

  // The merge FIFO absorbs every fill beat
  a_rmw_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_in_valid |-> !((rmw_fifo_wr_ptr[3] != rmw_fifo_rd_ptr[3]) && (rmw_fifo_wr_ptr[2:0] == rmw_fifo_rd_ptr[2:0])))
  else $error("ard_dp: RMW merge FIFO overflow");

  a_rmw_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) dp_rmw_done_valid |-> $past(dp_wb_wr_valid))
  else $error("ard_dp: RMW reported before its last beat was written");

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
    .eng_busy          (u_wr.eng_busy_q),
    .csr_ecc_en        (csr_ecc_en),
    .ecc_chk_valid     (ecc_chk_valid),
    .dp_chk_pop        (dp_chk_pop),
    .phy_rd_beat_err   (phy_rd_beat_err),
    .phy_rd_beat_idx   (phy_rd_beat_idx),
    .dp_rb_wr_err      (dp_rb_wr_err),
    .dp_ecc_wb_rd_en   (dp_ecc_wb_rd_en),
    .dp_scrub_buf_rd_en(dp_scrub_buf_rd_en),
    .dp_wchk_valid     (dp_wchk_valid),
    .dp_fill_valid     (dp_fill_valid),
    .dp_err_valid      (dp_err_valid),
    .dp_int_valid      (dp_int_valid),
    .dp_wb_wr_valid    (dp_wb_wr_valid),
    .dp_rmw_done_valid (dp_rmw_done_valid),
    .dp_scrub_rd_done  (dp_scrub_rd_done),
    .rmw_in_valid      (u_rmw.rmw_in_valid),
    .rmw_fifo_wr_ptr   (u_rmw.mfifo_wr_ptr_q),
    .rmw_fifo_rd_ptr   (u_rmw.mfifo_rd_ptr_q),
    .data_valid_s1     (u_wr.data_valid_s1),
    .data_src_s1       (u_wr.data_src_s1),
    .dp_wr_mask        (dp_wr_mask)
);
