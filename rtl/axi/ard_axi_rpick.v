// Read port burst picks

module ard_axi_rpick #(
    parameter NSLOT  = 4,
    parameter SLOT_W = 2,
    parameter REC_W  = 71
) (
    input  [      NSLOT-1:0] sl_open_q,
    input  [      NSLOT-1:0] sl_wait_q,
    input  [      NSLOT-1:0] sl_cur_q,
    input  [NSLOT*NSLOT-1:0] sl_older_q,
    input  [NSLOT*NSLOT-1:0] sl_same_q,
    input  [      NSLOT-1:0] sl_split,
    input  [      NSLOT-1:0] sl_rdy,
    input  [NSLOT*REC_W-1:0] sl_rec,
    output                   pick_sw_ok,
    output [     SLOT_W-1:0] pick_sw,
    output [      NSLOT-1:0] pick_sw_hot,
    output [      REC_W-1:0] rec_sw,
    output                   pick_ld_ok,
    output                   pick_ld_rdy,
    output [     SLOT_W-1:0] pick_ld,
    output [      NSLOT-1:0] pick_ld_hot,
    output [      REC_W-1:0] rec_rdy,
    output [      REC_W-1:0] rec_all
);

  // A burst may start when no older burst of its ID is unfinished, and when it is fully split or is
  // the oldest unfinished burst. A younger burst still waiting for lines is never started, because it
  // could then hold the R channel while older bursts hold the lines it needs. An unfinished slot is
  // open, and waiting while it is not the running one.
  reg [NSLOT-1:0] el_cur;
  reg [NSLOT-1:0] el_next;
  reg blk_other;
  reg blk_cur;
  reg old_seen_cur;
  reg old_seen_next;
  reg same_id;
  integer age;
  integer other;

  always @(*) begin
    for (age = 0; age < NSLOT; age = age + 1) begin
      blk_other     = 1'b0;
      blk_cur       = 1'b0;
      old_seen_cur  = 1'b0;
      old_seen_next = 1'b0;
      for (other = 0; other < NSLOT; other = other + 1) begin
        same_id = sl_same_q[age*NSLOT+other];
        if (sl_older_q[age*NSLOT+other] && sl_open_q[other]) begin
          old_seen_cur = 1'b1;
          if (sl_cur_q[other]) begin
            blk_cur = blk_cur || same_id;
          end
        end
        if (sl_older_q[age*NSLOT+other] && sl_wait_q[other]) begin
          blk_other     = blk_other || same_id;
          old_seen_next = 1'b1;
        end
      end
      el_cur[age]  = sl_wait_q[age] && !blk_other && !blk_cur && (sl_split[age] || !old_seen_cur);
      el_next[age] = sl_wait_q[age] && !blk_other && (sl_split[age] || !old_seen_next);
    end
  end

  // Switch target: the oldest other burst whose first beat is in the buffer. Next burst: the oldest
  // ready one, else the oldest one allowed. Both next-burst picks and their fields are formed side by
  // side and handed out apart, so the port chooses between them only at its registers.
  wire [NSLOT-1:0] sw_set = el_cur & sl_rdy;
  wire [NSLOT-1:0] rdy_set = el_next & sl_rdy;
  wire rdy_any = (rdy_set != {NSLOT{1'b0}});
  reg [NSLOT-1:0] sw_hot;
  reg [NSLOT-1:0] rdy_hot;
  reg [NSLOT-1:0] all_hot;
  reg sw_younger;
  reg rdy_younger;
  reg all_younger;
  integer pa;
  integer pb;

  always @(*) begin
    for (pa = 0; pa < NSLOT; pa = pa + 1) begin
      sw_younger  = 1'b0;
      rdy_younger = 1'b0;
      all_younger = 1'b0;
      for (pb = 0; pb < NSLOT; pb = pb + 1) begin
        if (sl_older_q[pa*NSLOT+pb] && sw_set[pb]) begin
          sw_younger = 1'b1;
        end
        if (sl_older_q[pa*NSLOT+pb] && rdy_set[pb]) begin
          rdy_younger = 1'b1;
        end
        if (sl_older_q[pa*NSLOT+pb] && el_next[pb]) begin
          all_younger = 1'b1;
        end
      end
      sw_hot[pa]  = sw_set[pa] && !sw_younger;
      rdy_hot[pa] = rdy_set[pa] && !rdy_younger;
      all_hot[pa] = el_next[pa] && !all_younger;
    end
  end

  // Select the fields with the one-hot picks, which come before their encoded form
  reg [REC_W-1:0] rec_sw_sel;
  reg [REC_W-1:0] rec_rdy_sel;
  reg [REC_W-1:0] rec_all_sel;
  reg [SLOT_W-1:0] sw_slot;
  reg [SLOT_W-1:0] rdy_slot;
  reg [SLOT_W-1:0] all_slot;
  integer si;

  always @(*) begin
    rec_sw_sel  = {REC_W{1'b0}};
    rec_rdy_sel = {REC_W{1'b0}};
    rec_all_sel = {REC_W{1'b0}};
    sw_slot     = {SLOT_W{1'b0}};
    rdy_slot    = {SLOT_W{1'b0}};
    all_slot    = {SLOT_W{1'b0}};
    for (si = 0; si < NSLOT; si = si + 1) begin
      rec_sw_sel  = rec_sw_sel | ({REC_W{sw_hot[si]}} & sl_rec[si*REC_W+:REC_W]);
      rec_rdy_sel = rec_rdy_sel | ({REC_W{rdy_hot[si]}} & sl_rec[si*REC_W+:REC_W]);
      rec_all_sel = rec_all_sel | ({REC_W{all_hot[si]}} & sl_rec[si*REC_W+:REC_W]);
      if (sw_hot[si]) begin
        sw_slot = si[SLOT_W-1:0];
      end
      if (rdy_hot[si]) begin
        rdy_slot = si[SLOT_W-1:0];
      end
      if (all_hot[si]) begin
        all_slot = si[SLOT_W-1:0];
      end
    end
  end

  assign pick_sw_ok  = (sw_set != {NSLOT{1'b0}});
  assign pick_sw     = sw_slot;
  assign pick_sw_hot = sw_hot;
  assign rec_sw      = rec_sw_sel;

  assign pick_ld_ok  = (el_next != {NSLOT{1'b0}});
  assign pick_ld_rdy = rdy_any;
  assign pick_ld     = rdy_any ? rdy_slot : all_slot;
  assign pick_ld_hot = rdy_any ? rdy_hot : all_hot;
  assign rec_rdy     = rec_rdy_sel;
  assign rec_all     = rec_all_sel;

endmodule
