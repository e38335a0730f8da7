// PHY read path checker

module ard_phy_sva (
    input        clk,
    input        rst_n,
    input [ 1:0] bnk_slot_valid,
    input        seq_own,
    input        seq_cmd_valid,
    input [ 1:0] phy_sel_rd_s0,
    input [ 1:0] phy_sel_mrr_s0,
    input        phy_push_s1,
    input [ 8:0] phy_push_tag_s1,
    input        phy_push_mrr_s1,
    input        phy_push_long_s1,
    input [35:0] phy_push_marks_s1,
    input [35:0] phy_expect_q,
    input [ 4:0] phy_rdlat,
    input        phy_fault_det,
    input        phy_fault_mode_q,
    input [ 5:0] phy_rdq_wr_ptr_q,
    input [ 5:0] phy_rdq_rd_ptr_q,
    input        phy_rd_beat_valid,
    input [ 8:0] phy_rd_beat_tag,
    input [ 1:0] phy_rd_beat_idx,
    input        phy_rd_beat_err,
    input        phy_mrr_valid,
    input        phy_fault,
    input        phy_rd_idle
);

  // Outstanding reads as pushed, oldest first
  logic [8:0] sb_tag[$];
  logic sb_mrr[$];
  logic [2:0] sb_beats[$];
  logic [1:0] sb_next_beat;
  logic sb_ok;

  wire [5:0] rdq_count = phy_rdq_wr_ptr_q - phy_rdq_rd_ptr_q;

  // One read per cycle enters the tag FIFO
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(phy_sel_rd_s0 | phy_sel_mrr_s0));

  // The tag FIFO never overflows
  a_rdq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rdq_count <= 6'd32);

  a_rdq_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) phy_push_s1 |-> rdq_count < 6'd32);

  // The sequencer and the bank unit never share slot 0
  a_slot0_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_own && seq_cmd_valid |-> !bnk_slot_valid[0]);

  // A new burst never lands on beats already expected
  a_marks_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_push_s1 && !phy_fault_mode_q && !phy_fault_det |->
      ((phy_expect_q >> 1) & phy_push_marks_s1) == 36'd0);

  // Read latency is at least one cycle
  a_rdlat_min :
  assert property (@(posedge clk) disable iff (!rst_n) phy_push_s1 |-> phy_rdlat >= 5'd1);

  // A fault is reported once per event
  a_fault_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) phy_fault |=> !phy_fault);

  a_fault_cause :
  assert property (@(posedge clk) disable iff (!rst_n) phy_fault_det |=> phy_fault);

  // Error beats only while flushing after a fault
  a_err_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_rd_beat_valid && phy_rd_beat_err |-> $past(
      phy_fault_mode_q
  ));

  // Good beats never come out during the fault state
  a_no_good_in_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_rd_beat_valid && !phy_rd_beat_err |-> !$past(
      phy_fault_mode_q
  ));

  // The MRR value and read beats never share a cycle
  a_mrr_excl :
  assert property (@(posedge clk) disable iff (!rst_n) !(phy_mrr_valid && phy_rd_beat_valid));

  // Check order and single completion of every tag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_tag.delete();
      sb_mrr.delete();
      sb_beats.delete();
      sb_next_beat = 2'd0;
    end else begin
      if (phy_rd_beat_valid) begin
        sb_ok = (sb_tag.size() != 0) && !sb_mrr[0] && (sb_tag[0] == phy_rd_beat_tag) &&
            (sb_next_beat == phy_rd_beat_idx);
        a_beat_order :
        assert (sb_ok)
        else
          $error("ard_phy_sva: beat tag %h idx %0d out of order", phy_rd_beat_tag, phy_rd_beat_idx);
        if (sb_ok) begin
          if ({1'b0, sb_next_beat} == sb_beats[0] - 3'd1) begin
            void'(sb_tag.pop_front());
            void'(sb_mrr.pop_front());
            void'(sb_beats.pop_front());
            sb_next_beat = 2'd0;
          end else begin
            sb_next_beat = sb_next_beat + 2'd1;
          end
        end
      end
      if (phy_mrr_valid) begin
        sb_ok = (sb_tag.size() != 0) && sb_mrr[0] && (sb_next_beat == 2'd0);
        a_mrr_order :
        assert (sb_ok)
        else $error("ard_phy_sva: mode-register value out of order");
        if (sb_ok) begin
          void'(sb_tag.pop_front());
          void'(sb_mrr.pop_front());
          void'(sb_beats.pop_front());
        end
      end
      a_idle_empty :
      assert (!phy_rd_idle || sb_tag.size() == 0)
      else $error("ard_phy_sva: idle with %0d reads outstanding", sb_tag.size());
      if (phy_push_s1) begin
        sb_tag.push_back(phy_push_tag_s1);
        sb_mrr.push_back(phy_push_mrr_s1);
        sb_beats.push_back(phy_push_long_s1 ? 3'd4 : 3'd2);
      end
    end
  end

endmodule

bind ard_phy ard_phy_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bnk_slot_valid(bnk_slot_valid),
    .seq_own(seq_own),
    .seq_cmd_valid(seq_cmd_valid),
    .phy_sel_rd_s0(phy_sel_rd_s0),
    .phy_sel_mrr_s0(phy_sel_mrr_s0),
    .phy_push_s1(phy_push_s1),
    .phy_push_tag_s1(phy_push_tag_s1),
    .phy_push_mrr_s1(phy_push_mrr_s1),
    .phy_push_long_s1(phy_push_long_s1),
    .phy_push_marks_s1(phy_push_marks_s1),
    .phy_expect_q(phy_expect_q),
    .phy_rdlat(phy_rdlat),
    .phy_fault_det(phy_fault_det),
    .phy_fault_mode_q(phy_fault_mode_q),
    .phy_rdq_wr_ptr_q(phy_rdq_wr_ptr_q),
    .phy_rdq_rd_ptr_q(phy_rdq_rd_ptr_q),
    .phy_rd_beat_valid(phy_rd_beat_valid),
    .phy_rd_beat_tag(phy_rd_beat_tag),
    .phy_rd_beat_idx(phy_rd_beat_idx),
    .phy_rd_beat_err(phy_rd_beat_err),
    .phy_mrr_valid(phy_mrr_valid),
    .phy_fault(phy_fault),
    .phy_rd_idle(phy_rd_idle)
);
