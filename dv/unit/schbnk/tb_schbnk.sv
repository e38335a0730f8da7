// Scheduler and bank unit testbench

module tb_schbnk;

  `include "ard_defs.vh"

  localparam int NRQ = ARD_RQ_N;
  localparam int NWQ = ARD_WQ_N;

  // Loop bounds held in variables keep the per-entry loops rolled in compiled simulators
  int n_rq = NRQ;
  int n_wq = NWQ;
  localparam int DUE_BOUND = 400;
  localparam int DRAIN_LIMIT = 20000;
  localparam int DUE_CCD_BOUND = 12;
  localparam int DIST_MAX = 1024;
  localparam int SOLO_LIMIT = 3000;

  // Cycles from a fill's RD to the ready flag of a read that waits for its check bytes
  localparam int FILL_LAT = 33;

  // Pick pipeline and slot term of the real-time bound
  localparam int PICK_BOUND = 4;

  // Test plan timing set at 575 MHz, in ARD_T_* order
  localparam int TIM575[0:29] = '{
      11,
      11,
      13,
      25,
      35,
      3,
      3,
      12,
      4,
      2,
      6,
      4,
      12,
      20,
      5,
      16,
      2,
      2,
      162,
      81,
      52,
      2244,
      280,
      5,
      166,
      9,
      6,
      9,
      17,
      7
  };

  // Test plan timing set at 200 MHz, in the same order
  localparam int TIM200[0:29] = '{
      4,
      4,
      5,
      9,
      12,
      1,
      1,
      4,
      4,
      2,
      2,
      2,
      7,
      7,
      2,
      16,
      2,
      2,
      56,
      28,
      18,
      780,
      97,
      2,
      58,
      3,
      2,
      3,
      9,
      4
  };

  // Real-time bound at deadline 0 with ECC off and one rank, from the design document
  localparam int B0_575 = 285;
  localparam int B0_200 = 126;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  int seed;
  bit verbose;
  int passed = 0;
  int failed = 0;
  int errors = 0;
  longint cyc = 0;

  // Configuration. The sequencer controls change on the clock edge, as the sequencer's flops do.
  logic seq_running_set;
  logic seq_own_set;
  logic seq_running;
  logic seq_own;
  logic [1:0] csr_page_policy;
  logic [15:0] csr_page_timer;
  logic [5:0] csr_wr_hi;
  logic [5:0] csr_wr_lo;
  logic [7:0] csr_rank_group;
  logic csr_two_ranks;
  logic [1:0] csr_bank_org;
  logic csr_bl32;
  logic csr_ref_per_bank;
  logic [ARD_TIM_BUS_W-1:0] csr_tim_act;

  always @(posedge clk) begin
    seq_running <= seq_running_set;
    seq_own <= seq_own_set;
  end

  // Queue model state, driven to the scheduler as registered outputs
  logic [NRQ-1:0] rq_valid, rq_ready, rq_hit, rq_rank, rq_due, rq_aged;
  logic [ NRQ*4-1:0] rq_bank;
  logic [NRQ*18-1:0] rq_row;
  logic [ NRQ*6-1:0] rq_col;
  logic [ NRQ*2-1:0] rq_class;
  logic [ NRQ*7-1:0] rq_rbl;
  logic [ NRQ*8-1:0] rq_age;
  logic [NWQ-1:0] wq_valid, wq_ready, wq_hit, wq_rank, wq_aged, wq_lock, wq_blocks;
  // Older unissued write of the same line, as the queue points each write at it
  logic [NWQ-1:0] wq_pred_valid;
  logic [NWQ*5-1:0] wq_pred_idx;
  bit wq_awaited_q[NWQ];
  logic [NWQ*4-1:0] wq_bank;
  logic [NWQ*18-1:0] wq_row;
  logic [NWQ*6-1:0] wq_col;
  logic [NWQ*2-1:0] wq_class;
  logic [NWQ*7-1:0] wq_wbl;
  logic [NWQ*2-1:0] wq_src;
  logic wb_drain;
  logic [NWQ*64-1:0] wq_mask;
  logic [NWQ*8-1:0] wq_age;
  logic rd_dep_wr;
  logic [NRQ-1:0] rq_dep_valid;
  logic [NRQ*5-1:0] rq_dep_idx;

  // Model-side bookkeeping
  int rq_age_full[NRQ];
  int rq_wait_wr[NRQ];
  int rq_wait_fill[NRQ];
  bit rq_due_ready[NRQ];
  int rq_unready[NRQ];
  int rq_due_at[NRQ];
  bit rq_issued[NRQ];
  longint rq_id[NRQ];
  int wq_age_full[NWQ];
  int wq_wait_rd[NWQ];
  int wq_unready[NWQ];
  int wq_lock_left[NWQ];
  int wq_lock_period[NWQ];
  bit wq_issued[NWQ];
  longint wq_id[NWQ];
  longint inserted, issued, drops;
  int rt_deadline;
  int age_limit;
  // Cycles per step of the age field in the pick keys, 1 by default, which saturates it at 255 cycles
  int age_step = 1;
  int max_due_wait;
  int lock_rate;
  logic [NWQ-1:0] wq_busy_seen;
  bit late_lock;
  int late_locks;
  logic [NWQ-1:0] late_next = '0;
  logic [NWQ-1:0] wq_lock_late = '0;
  logic [NWQ-1:0] wq_lock_edge = '0;
  wire [NWQ-1:0] wq_lock_all = wq_lock_edge | wq_lock_late;

  // Give the bank unit the lock flags on the clock edge, as the queue's flops do, so that a lock that
  // ends in the middle of a cycle cannot pass the bank unit's check after the bench has logged the slots
  always @(posedge clk) begin
    wq_lock_late <= late_next;
    wq_lock_edge <= wq_lock;
  end

  // Refresh source. The request flags leave flops on the rising edge, as in ard_ref, so that a
  // change reaches the scheduler in the cycle after the decision and not half a cycle early.
  logic [1:0] ref_req, ref_urgent;
  logic [1:0] ref_req_set, ref_urgent_set;
  logic ref_pb;
  logic [7:0] ref_bank, ref_bank_set;
  always @(posedge clk) begin
    ref_req <= ref_req_set;
    ref_urgent <= ref_urgent_set;
    ref_bank <= ref_bank_set;
  end

  int ref_owed[2];
  int ref_timer[2];
  int ref_next_bank[2];
  int ref_limit;
  bit ref_enable;
  int max_owed;

  // DUT wiring
  wire sch_col_valid, sch_col_wr, sch_col_ap;
  wire [5:0] sch_col_idx;
  wire sch_col_rank;
  wire [3:0] sch_col_bank;
  wire [17:0] sch_col_row;
  wire [5:0] sch_col_colad;
  wire [8:0] sch_col_tag;
  wire [6:0] sch_col_wbl;
  wire [63:0] sch_col_mask;
  wire [1:0] sch_row_valid, sch_row_urgent;
  wire [7:0] sch_row_code, sch_row_bank;
  wire [35:0] sch_row_row;
  wire [63:0] sch_rq_busy;
  wire [31:0] sch_wq_busy;
  wire [31:0] sch_wq_due;
  wire sch_pipe_busy;
  wire [1:0] bnk_slot_valid, bnk_slot_rank, bnk_slot_ap;
  wire [7:0] bnk_slot_code, bnk_slot_bank;
  wire [35:0] bnk_slot_row;
  wire [11:0] bnk_slot_col;
  wire [17:0] bnk_slot_tag;
  wire bnk_wr_issue_valid;
  wire [6:0] bnk_wr_issue_wbl;
  wire [63:0] bnk_wr_issue_mask;
  wire [1:0] bnk_ev_valid, bnk_ev_rank, bnk_ev_ap;
  wire [7:0] bnk_ev_code, bnk_ev_bank;
  wire [35:0] bnk_ev_row;
  wire bnk_col_issue_valid, bnk_col_issue_wr, bnk_col_drop_valid, bnk_col_drop_wr;
  wire [5:0] bnk_col_issue_idx, bnk_col_drop_idx;
  wire [31:0] bnk_open;
  wire [32*18-1:0] bnk_open_row;
  wire bnk_idle;
  wire [31:0] bnk_rd_soon, bnk_wr_soon, bnk_act_soon, bnk_pre_soon, bnk_rowtmr_soon;
  wire [1:0] bnk_prea_soon, bnk_pbr_soon;

  ard_sch u_sch (
      .clk(clk),
      .rst_n(rst_n),
      .seq_running(seq_running),
      .csr_page_policy(csr_page_policy),
      .csr_page_timer(csr_page_timer),
      .ecc_wb_drain(wb_drain),
      .csr_wr_hi(csr_wr_hi),
      .csr_wr_lo(csr_wr_lo),
      .csr_rank_group(csr_rank_group),
      .csr_two_ranks(csr_two_ranks),
      .csr_bank_org(csr_bank_org),
      .csr_bl32(csr_bl32),
      .txq_rq_valid(rq_valid),
      .txq_rq_ready(rq_ready),
      .txq_rq_hit(rq_hit),
      .txq_rq_rank(rq_rank),
      .txq_rq_bank(rq_bank),
      .txq_rq_row(rq_row),
      .txq_rq_col(rq_col),
      .txq_rq_class(rq_class),
      .txq_rq_rbl(rq_rbl),
      .txq_wq_valid(wq_valid),
      .txq_wq_ready(wq_ready),
      .txq_wq_hit(wq_hit),
      .txq_wq_rank(wq_rank),
      .txq_wq_bank(wq_bank),
      .txq_wq_row(wq_row),
      .txq_wq_col(wq_col),
      .txq_wq_class(wq_class),
      .txq_wq_wbl(wq_wbl),
      .txq_wq_mask(wq_mask),
      .txq_wq_src(wq_src),
      .txq_wq_blocks_rd(wq_blocks),
      .txq_wq_ecc_wait(32'd0),
      .txq_rq_dep_valid(rq_dep_valid),
      .txq_rq_dep_idx(rq_dep_idx),
      .txq_wq_pred_valid(wq_pred_valid),
      .txq_wq_pred_idx(wq_pred_idx),
      .txq_rd_dep_wr(rd_dep_wr),
      .qos_rq_age(rq_age),
      .qos_rq_due(rq_due),
      .qos_rq_late(rq_due),
      .qos_rq_aged(rq_aged),
      .qos_wq_age(wq_age),
      .qos_wq_aged(wq_aged),
      .ref_req(ref_req),
      .ref_urgent(ref_urgent),
      .ref_pb(ref_pb),
      .ref_bank(ref_bank),
      .ref_pwr_valid(2'b00),
      .ref_pwr_code(8'd0),
      .ref_pwr_down(2'b00),
      .txq_rank_pending({|(rq_valid & rq_rank) || |(wq_valid & wq_rank),
                         |(rq_valid & ~rq_rank) || |(wq_valid & ~wq_rank)}),
      .bnk_open(bnk_open),
      .bnk_open_row(bnk_open_row),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr(bnk_col_issue_wr),
      .bnk_col_issue_idx(bnk_col_issue_idx),
      .bnk_col_drop_valid(bnk_col_drop_valid),
      .bnk_col_drop_wr(bnk_col_drop_wr),
      .bnk_col_drop_idx(bnk_col_drop_idx),
      .bnk_ev_valid(bnk_ev_valid),
      .bnk_ev_code(bnk_ev_code),
      .bnk_ev_rank(bnk_ev_rank),
      .bnk_ev_bank(bnk_ev_bank),
      .bnk_rd_soon(bnk_rd_soon),
      .bnk_wr_soon(bnk_wr_soon),
      .bnk_act_soon(bnk_act_soon),
      .bnk_pre_soon(bnk_pre_soon),
      .bnk_rowtmr_soon(bnk_rowtmr_soon),
      .bnk_prea_soon(bnk_prea_soon),
      .bnk_pbr_soon(bnk_pbr_soon),
      .sch_col_valid(sch_col_valid),
      .sch_col_wr(sch_col_wr),
      .sch_col_idx(sch_col_idx),
      .sch_col_rank(sch_col_rank),
      .sch_col_bank(sch_col_bank),
      .sch_col_row(sch_col_row),
      .sch_col_colad(sch_col_colad),
      .sch_col_ap(sch_col_ap),
      .sch_col_tag(sch_col_tag),
      .sch_col_wbl(sch_col_wbl),
      .sch_col_mask(sch_col_mask),
      .sch_row_valid(sch_row_valid),
      .sch_row_code(sch_row_code),
      .sch_row_bank(sch_row_bank),
      .sch_row_row(sch_row_row),
      .sch_row_urgent(sch_row_urgent),
      .sch_rq_busy(sch_rq_busy),
      .sch_wq_busy(sch_wq_busy),
      .sch_wq_due(sch_wq_due),
      .sch_pipe_busy(sch_pipe_busy)
  );

  ard_bnk u_bnk (
      .clk(clk),
      .rst_n(rst_n),
      .csr_tim_act(csr_tim_act),
      .csr_bank_org(csr_bank_org),
      .csr_bl32(csr_bl32),
      .csr_ref_per_bank(csr_ref_per_bank),
      .seq_own(seq_own),
      .seq_cmd_valid(1'b0),
      .seq_cmd_code(4'd0),
      .seq_cmd_rank(1'b0),
      .sch_col_valid(sch_col_valid),
      .sch_col_wr(sch_col_wr),
      .sch_col_idx(sch_col_idx),
      .sch_col_rank(sch_col_rank),
      .sch_col_bank(sch_col_bank),
      .sch_col_row(sch_col_row),
      .sch_col_colad(sch_col_colad),
      .sch_col_ap(sch_col_ap),
      .sch_col_tag(sch_col_tag),
      .sch_col_wbl(sch_col_wbl),
      .sch_col_mask(sch_col_mask),
      .sch_row_valid(sch_row_valid),
      .sch_row_code(sch_row_code),
      .sch_row_bank(sch_row_bank),
      .sch_row_row(sch_row_row),
      .sch_row_urgent(sch_row_urgent),
      .sch_pipe_busy(sch_pipe_busy),
      .txq_wq_lock(wq_lock_all),
      .bnk_slot_valid(bnk_slot_valid),
      .bnk_slot_code(bnk_slot_code),
      .bnk_slot_rank(bnk_slot_rank),
      .bnk_slot_bank(bnk_slot_bank),
      .bnk_slot_row(bnk_slot_row),
      .bnk_slot_col(bnk_slot_col),
      .bnk_slot_ap(bnk_slot_ap),
      .bnk_slot_tag(bnk_slot_tag),
      .bnk_wr_issue_valid(bnk_wr_issue_valid),
      .bnk_wr_issue_wbl(bnk_wr_issue_wbl),
      .bnk_wr_issue_mask(bnk_wr_issue_mask),
      .bnk_ev_valid(bnk_ev_valid),
      .bnk_ev_code(bnk_ev_code),
      .bnk_ev_rank(bnk_ev_rank),
      .bnk_ev_bank(bnk_ev_bank),
      .bnk_ev_row(bnk_ev_row),
      .bnk_ev_ap(bnk_ev_ap),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr(bnk_col_issue_wr),
      .bnk_col_issue_idx(bnk_col_issue_idx),
      .bnk_col_drop_valid(bnk_col_drop_valid),
      .bnk_col_drop_wr(bnk_col_drop_wr),
      .bnk_col_drop_idx(bnk_col_drop_idx),
      .bnk_open(bnk_open),
      .bnk_open_row(bnk_open_row),
      .bnk_idle(bnk_idle),
      .bnk_quiet(),
      .bnk_rd_soon(bnk_rd_soon),
      .bnk_wr_soon(bnk_wr_soon),
      .bnk_act_soon(bnk_act_soon),
      .bnk_pre_soon(bnk_pre_soon),
      .bnk_rowtmr_soon(bnk_rowtmr_soon),
      .bnk_prea_soon(bnk_prea_soon),
      .bnk_pbr_soon(bnk_pbr_soon)
  );

  schbnk_timing_chk u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .tim(csr_tim_act),
      .bank_org(csr_bank_org),
      .bl32(csr_bl32),
      .slot_valid(bnk_slot_valid),
      .slot_code(bnk_slot_code),
      .slot_rank(bnk_slot_rank),
      .slot_bank(bnk_slot_bank),
      .slot_row(bnk_slot_row),
      .slot_ap(bnk_slot_ap)
  );

  // Bank unit on its own, with row and column candidates from the testbench
  logic solo_row_valid = 0;
  logic [3:0] solo_row_code = '0;
  logic solo_col_valid = 0;
  logic solo_col_wr = 0;
  logic solo_col_ap = 0;
  wire [1:0] solo_slot_valid;
  wire [7:0] solo_slot_code;
  /* verilator lint_off PINCONNECTEMPTY */
  ard_bnk u_bnk_solo (
      .clk(clk),
      .rst_n(rst_n),
      .csr_tim_act(csr_tim_act),
      .csr_bank_org(csr_bank_org),
      .csr_bl32(csr_bl32),
      .csr_ref_per_bank(csr_ref_per_bank),
      .seq_own(1'b0),
      .seq_cmd_valid(1'b0),
      .seq_cmd_code(4'd0),
      .seq_cmd_rank(1'b0),
      .sch_col_valid(solo_col_valid),
      .sch_col_wr(solo_col_wr),
      .sch_col_idx(6'd0),
      .sch_col_rank(1'b0),
      .sch_col_bank(4'd0),
      .sch_col_row(18'd0),
      .sch_col_colad(6'd0),
      .sch_col_ap(solo_col_ap),
      .sch_col_tag(9'd0),
      .sch_col_wbl(7'd0),
      .sch_col_mask({64{1'b1}}),
      .sch_row_valid({1'b0, solo_row_valid}),
      .sch_row_code({4'd0, solo_row_code}),
      .sch_row_bank(8'd0),
      .sch_row_row(36'd0),
      .sch_row_urgent(2'b00),
      .sch_pipe_busy(1'b0),
      .txq_wq_lock(32'd0),
      .bnk_slot_valid(solo_slot_valid),
      .bnk_slot_code(solo_slot_code),
      .bnk_slot_rank(),
      .bnk_slot_bank(),
      .bnk_slot_row(),
      .bnk_slot_col(),
      .bnk_slot_ap(),
      .bnk_slot_tag(),
      .bnk_wr_issue_valid(),
      .bnk_wr_issue_wbl(),
      .bnk_wr_issue_mask(),
      .bnk_ev_valid(),
      .bnk_ev_code(),
      .bnk_ev_rank(),
      .bnk_ev_bank(),
      .bnk_ev_row(),
      .bnk_ev_ap(),
      .bnk_col_issue_valid(),
      .bnk_col_issue_wr(),
      .bnk_col_issue_idx(),
      .bnk_col_drop_valid(),
      .bnk_col_drop_wr(),
      .bnk_col_drop_idx(),
      .bnk_open(),
      .bnk_open_row(),
      .bnk_idle(),
      .bnk_quiet(),
      .bnk_rd_soon(),
      .bnk_wr_soon(),
      .bnk_act_soon(),
      .bnk_pre_soon(),
      .bnk_rowtmr_soon(),
      .bnk_prea_soon(),
      .bnk_pbr_soon()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Xorshift generator, so that every simulator draws the same sequence from one seed
  int unsigned rng_state = 32'h1234_5678;

  function automatic int rnd(input int n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return (n <= 1) ? 0 : int'(rng_state % n);
  endfunction

  function automatic logic [7:0] age_field(input int wait_cycles);
    int steps;
    steps = wait_cycles / age_step;
    return (steps > 255) ? 8'hff : steps[7:0];
  endfunction

  task automatic error(input string what);
    errors++;
    $display("[%0t] ERROR: %s", $time, what);
  endtask

  // Race hooks of the directed cases. Each watches the row picker's second stage and changes the
  // refresh or due state on the edge that registers the chosen command.
  int race_ref_rank = -1;
  int race_due_bank = -1;
  int race_due_entry = -1;
  bit race_due_pre;
  longint race_cyc = -1;
  bit rq_force_due[NRQ];
  bit [NRQ-1:0] rq_war;

  // Banks that a rank's pending refresh covers, as the scheduler sees them
  function automatic bit ref_covers(input int r, input int b);
    int rb;
    rb = ref_bank[r*4+:4];
    if (!ref_pb) return (csr_bank_org != ARD_ORG_8B) || b < 8;
    return b == rb || (csr_bank_org != ARD_ORG_8B && b == (rb ^ 8));
  endfunction

  // A due read keeps its row once it, or the write it waits for, can issue. A read counts from the
  // cycle it is due and ready, a write from two cycles after it is ready and awaited by a due read
  // (the inheritance register and the bank summary), or after it is ready as a real-time write-back.
  // Both keep counting through a later drop of the ready flag.
  bit rq_live_seen[NRQ];
  longint wq_live_cyc[NWQ];

  // A real-time write-back counts as due only while no refresh holds its bank at the postponement
  // limit or occupies it. The bench takes a refresh to occupy its banks for its RFC and two cycles
  // of the bank unit's look-ahead.
  longint ref_busy_until[2][16];

  function automatic bit wb_ref_blocked(input int w);
    int r, b;
    r = wq_rank[w];
    b = wq_bank[w*4+:4];
    return (ref_req[r] && ref_urgent[r] && ref_covers(r, b)) || cyc <= ref_busy_until[r][b] + 2;
  endfunction

  function automatic bit wq_live(input int w);
    return wq_valid[w] && !wq_issued[w] && wq_live_cyc[w] >= 0 && cyc >= wq_live_cyc[w] + 2;
  endfunction

  function automatic bit rq_holds(input int q);
    return rq_valid[q] && !rq_issued[q] && rq_due_at[q] >= 0 &&
        (rq_live_seen[q] || (rq_wait_wr[q] >= 0 && wq_live(rq_wait_wr[q])));
  endfunction

  // Check one row command against the urgent refresh and the due entries of its bank that can issue
  task automatic check_row_rules(input int code, input int r, input int b, input int row);
    bit served;
    bit holds;
    int eb;
    int erow;
    if (code == ARD_CMD_ACT && ref_req[r] && ref_urgent[r] && ref_covers(r, b))
      error($sformatf("ACT to rank %0d bank %0d while its refresh is urgent", r, b));
    if (sch_row_urgent[r]) return;
    for (int e = 0; e < n_rq + n_wq; e++) begin
      if (e < n_rq) begin
        holds = rq_holds(e) && rq_rank[e] == r[0];
        eb = rq_bank[e*4+:4];
        erow = rq_row[e*18+:18];
      end else begin
        holds = wq_live(e - n_rq) && wq_rank[e-n_rq] == r[0];
        eb = wq_bank[(e-n_rq)*4+:4];
        erow = wq_row[(e-n_rq)*18+:18];
      end
      if (holds && (eb == b || code == ARD_CMD_PREA)) begin
        if ((code == ARD_CMD_PRE || code == ARD_CMD_PREA) && bnk_open[r*16+eb] &&
            bnk_open_row[(r*16+eb)*18+:18] == erow)
          error($sformatf("PRE closes the open row of due %s %0d", e < n_rq ? "read" : "write",
                          e < n_rq ? e : e - n_rq));
        if (code == ARD_CMD_ACT && erow != row[17:0]) begin
          served = 0;
          for (int k = 0; k < n_rq; k++)
          if (rq_holds(k) && rq_rank[k] == r[0] && rq_bank[k*4+:4] == b[3:0] &&
              rq_row[k*18+:18] == row[17:0])
            served = 1;
          for (int w = 0; w < n_wq; w++)
          if (wq_live(w) && wq_rank[w] == r[0] && wq_bank[w*4+:4] == b[3:0] &&
              wq_row[w*18+:18] == row[17:0])
            served = 1;
          if (!served)
            error($sformatf("ACT of another row to the bank of due %s %0d", e < n_rq ? "read" : "write",
                            e < n_rq ? e : e - n_rq));
        end
      end
    end
  endtask

  // Command trace for directed checks
  longint last_cmd_cyc[16];
  int trace_code[$];
  int trace_rank[$];
  int trace_bank[$];
  int trace_row[$];
  bit trace_ap[$];
  longint trace_cyc[$];
  longint trace_tag[$];
  longint rq_issue_cyc[NRQ];
  longint id_issue_cyc[longint];
  longint wq_issue_cyc[NWQ];

  // Traffic generator
  int gen_mode;  // 0 off, 1 sequential reads, 2 random 2:1, 3 local mix, 4 four read streams
  int gen_rows;
  longint gen_count;
  longint seq_addr;
  longint stream_addr[4];
  // Reads each stream keeps queued, about what a port with 8 bursts in flight has in the queue at the
  // top level, where the rest wait for their data or their return
  localparam int STREAM_DEPTH = 4;
  int rt_percent;
  int raw_percent;
  int ranks;

  function automatic int free_rq();
    for (int i = 0; i < n_rq; i++) if (!rq_valid[i]) return i;
    return -1;
  endfunction

  function automatic int free_wq();
    for (int i = 0; i < n_wq; i++) if (!wq_valid[i]) return i;
    return -1;
  endfunction

  function automatic bit bank_hit(input int r, input int b, input int row);
    return bnk_open[r*16+b] && (bnk_open_row[(r*16+b)*18+:18] == row);
  endfunction

  // Insert a read, with RAW ordering against queued writes
  task automatic put_read(input int i, input int r, input int b, input int row, input int col,
                          input int cls, input int unready);
    rq_valid[i] = 1;
    rq_rank[i] = r[0];
    rq_bank[i*4+:4] = b[3:0];
    rq_row[i*18+:18] = row[17:0];
    rq_col[i*6+:6] = col[5:0];
    rq_class[i*2+:2] = cls[1:0];
    rq_rbl[i*7+:7] = i[6:0];
    rq_hit[i] = bank_hit(r, b, row);
    rq_age_full[i] = 0;
    rq_due_at[i] = -1;
    rq_issued[i] = 0;
    rq_unready[i] = unready;
    rq_wait_wr[i] = -1;
    rq_wait_fill[i] = -1;
    rq_due_ready[i] = 0;
    rq_live_seen[i] = 0;
    for (int w = 0; w < n_wq; w++) begin
      if (wq_valid[w] && !wq_issued[w] && wq_rank[w] == r[0] && wq_bank[w*4+:4] == b[3:0] &&
          wq_row[w*18+:18] == row[17:0] && wq_col[w*6+:6] == col[5:0])
        rq_wait_wr[i] = w;
    end
    rq_id[i] = inserted;
    inserted++;
  endtask

  // Insert a write, with WAR ordering against waiting reads
  task automatic put_write(input int i, input int r, input int b, input int row, input int col,
                           input int cls, input bit partial);
    wq_valid[i] = 1;
    wq_rank[i] = r[0];
    wq_bank[i*4+:4] = b[3:0];
    wq_row[i*18+:18] = row[17:0];
    wq_col[i*6+:6] = col[5:0];
    wq_class[i*2+:2] = cls[1:0];
    wq_wbl[i*7+:7] = i[6:0];
    wq_src[i*2+:2] = ARD_WSRC_PORT;
    wq_live_cyc[i] = -1;
    wq_lock_period[i] = 0;
    wq_mask[i*64+:64] = partial ? 64'h0000_0000_FFFF_00FF : {64{1'b1}};
    wq_hit[i] = bank_hit(r, b, row);
    wq_age_full[i] = 0;
    wq_issued[i] = 0;
    wq_unready[i] = 0;
    wq_lock_left[i] = 0;
    wq_wait_rd[i] = -1;
    wq_pred_valid[i] = 0;
    wq_pred_idx[i*5+:5] = '0;
    wq_awaited_q[i] = 0;
    for (int w = 0; w < n_wq; w++) begin
      if (w != i && wq_valid[w] && !wq_issued[w] && wq_rank[w] == r[0] && wq_bank[w*4+:4] == b[3:0] &&
          wq_row[w*18+:18] == row[17:0] && wq_col[w*6+:6] == col[5:0] &&
          (!wq_pred_valid[i] || wq_id[w] > wq_id[wq_pred_idx[i*5+:5]])) begin
        wq_pred_valid[i] = 1;
        wq_pred_idx[i*5+:5] = w[4:0];
      end
    end
    for (int q = 0; q < n_rq; q++) begin
      if (rq_valid[q] && !rq_issued[q] && rq_rank[q] == r[0] && rq_bank[q*4+:4] == b[3:0] &&
          rq_row[q*18+:18] == row[17:0] && rq_col[q*6+:6] == col[5:0])
        wq_wait_rd[i] = q;
    end
    wq_id[i] = inserted;
    inserted++;
  endtask

  task automatic gen_step();
    int i;
    int r, b, row, col;
    bit do_read;
    if (gen_mode == 0) return;
    if (gen_mode == 1) begin
      i = free_rq();
      if (i >= 0) begin
        b   = int'(seq_addr % 16);
        col = int'((seq_addr / 16) % 32) * 2;
        row = int'(seq_addr / 512) % 16384;
        put_read(i, 0, b, row, col, ARD_CLASS_BE, 0);
        seq_addr++;
      end
      return;
    end
    if (gen_mode == 4) begin
      int queued;
      i = free_rq();
      r = int'(gen_count % 4);
      gen_count++;
      queued = 0;
      for (int q = 0; q < n_rq; q++) if (rq_valid[q] && !rq_issued[q] && rq_row[q*18+:18] / 1024 == r) queued++;
      if (i >= 0 && queued < STREAM_DEPTH) begin
        b   = int'(stream_addr[r] % 16);
        col = int'((stream_addr[r] / 16) % 32) * 2;
        row = r * 1024 + int'(stream_addr[r] / 512) % 1024;
        put_read(i, (ranks == 2) ? r % 2 : 0, b, row, col, ARD_CLASS_BE, 0);
        stream_addr[r]++;
      end
      return;
    end
    // Keep the 2:1 order, waiting for space in the queue the next access needs
    do_read = (gen_count % 3) != 2;
    if (do_read ? (free_rq() < 0) : (free_wq() < 0)) return;
    gen_count++;
    r   = (ranks == 2) ? rnd(2) : 0;
    b   = rnd((csr_bank_org == ARD_ORG_8B) ? 8 : 16);
    row = rnd(gen_rows);
    col = rnd(32) * 2;
    if (do_read) begin
      i = free_rq();
      if (i >= 0) begin
        if (gen_mode == 3 && rnd(100) < raw_percent) begin
          for (int w = 0; w < n_wq; w++) begin
            if (wq_valid[w] && !wq_issued[w]) begin
              r   = wq_rank[w];
              b   = wq_bank[w*4+:4];
              row = wq_row[w*18+:18];
              col = wq_col[w*6+:6];
              break;
            end
          end
        end
        put_read(i, r, b, row, col, (rnd(100) < rt_percent) ? ARD_CLASS_RT : (rnd(4
                 ) == 0) ? ARD_CLASS_LL : ARD_CLASS_BE, (gen_mode == 3 && rnd(8) == 0) ? rnd(20
                 ) : 0);
      end
    end else begin
      i = free_wq();
      if (i >= 0) put_write(i, r, b, row, col, ARD_CLASS_BE, gen_mode == 3 && rnd(4) == 0);
    end
  endtask

  // Check and retire one issued column command
  task automatic col_slot(input int code, input int r, input int b, input int row, input int col,
                          input bit ap, input int tag);
    int i;
    if (code == ARD_CMD_RD) begin
      i = tag & 7'h7f;
      if ((tag >> 7) != ARD_TAG_PORT) error("read tag kind");
      if (!rq_valid[i] || rq_issued[i]) error($sformatf("RD for read entry %0d not waiting", i));
      else if (rq_rank[i] != r[0] || rq_bank[i*4+:4] != b[3:0] || rq_row[i*18+:18] != row[17:0] ||
               rq_col[i*6+:6] != col[5:0])
        error($sformatf("RD fields differ from read entry %0d", i));
      else if (!rq_ready[i]) error($sformatf("RD for read entry %0d that is not ready", i));
      rq_issued[i] = 1;
      rq_issue_cyc[i] = cyc;
      id_issue_cyc[rq_id[i]] = cyc;
      if (rq_due_at[i] >= 0 && rq_age_full[i] - rq_due_at[i] > max_due_wait)
        max_due_wait = rq_age_full[i] - rq_due_at[i];
      for (int w = 0; w < n_wq; w++) if (wq_wait_rd[w] == i) wq_wait_rd[w] = -1;
      for (int q = 0; q < n_rq; q++) begin
        if (rq_wait_fill[q] == i) begin
          rq_wait_fill[q] = -1;
          rq_unready[q] = FILL_LAT;
        end
      end
    end else begin
      if (!bnk_wr_issue_valid) error("WR without a write issue to the data path");
      i = bnk_wr_issue_wbl;
      if (!wq_valid[i] || wq_issued[i]) error($sformatf("WR for write entry %0d not waiting", i));
      else if (wq_rank[i] != r[0] || wq_bank[i*4+:4] != b[3:0] || wq_row[i*18+:18] != row[17:0] ||
               wq_col[i*6+:6] != col[5:0])
        error($sformatf("WR fields differ from write entry %0d", i));
      else if (wq_lock_all[i]) error($sformatf("WR for locked write entry %0d", i));
      if (bnk_wr_issue_mask != wq_mask[i*64+:64]) error("write mask differs");
      if ((code == ARD_CMD_MWR) != (csr_bl32 ? (wq_mask[i*64+:64] != {64{1'b1}}) :
                                    (wq_mask[i*64+:32] != {32{1'b1}})))
        error("WR and MWR choice");
      wq_issued[i] = 1;
      wq_issue_cyc[i] = cyc;
      id_issue_cyc[wq_id[i]] = cyc;
      for (int q = 0; q < n_rq; q++) if (rq_wait_wr[q] == i) rq_wait_wr[q] = -1;
      for (int w = 0; w < n_wq; w++) if (wq_pred_valid[w] && wq_pred_idx[w*5+:5] == i[4:0]) wq_pred_valid[w] = 0;
    end
    issued++;
  endtask

  // Queue model, refresh source and checks, once per cycle
  always @(negedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
      if (bnk_slot_valid != 2'b00 || sch_col_valid || sch_row_valid != 2'b00 || bnk_idle)
        error("command or candidate while in reset");
    end else begin
      cyc <= cyc + 1;

      // Record the slots
      for (int s = 0; s < 2; s++) begin
        if (bnk_slot_valid[s]) begin
          int code;
          int r;
          int b;
          code = bnk_slot_code[s*4+:4];
          r = bnk_slot_rank[s];
          b = bnk_slot_bank[s*4+:4];
          trace_code.push_back(code);
          trace_rank.push_back(r);
          trace_bank.push_back(b);
          trace_row.push_back(bnk_slot_row[s*18+:18]);
          trace_ap.push_back(bnk_slot_ap[s]);
          trace_cyc.push_back(cyc);
          trace_tag.push_back(bnk_slot_tag[s*9+:9]);
          if (code == ARD_CMD_ACT || code == ARD_CMD_PRE || code == ARD_CMD_PREA)
            check_row_rules(code, r, b, bnk_slot_row[s*18+:18]);
          if (code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR)
            col_slot(code, r, b, bnk_slot_row[s*18+:18], bnk_slot_col[s*6+:6], bnk_slot_ap[s],
                     bnk_slot_tag[s*9+:9]);
          if (code == ARD_CMD_REFAB || code == ARD_CMD_REFPB) begin
            for (int k = 0; k < 16; k++) begin
              if (code == ARD_CMD_REFAB ? (csr_bank_org != ARD_ORG_8B || k < 8) :
                  (k == b || (csr_bank_org != ARD_ORG_8B && k == (b ^ 8))))
                ref_busy_until[r][k] = cyc + tim(code == ARD_CMD_REFAB ? ARD_T_RFCAB : ARD_T_RFCPB);
            end
            ref_owed[r]--;
            if (code == ARD_CMD_REFPB && b != ref_bank[r*4+:4]) error("REFPB to the wrong bank");
            if (code == ARD_CMD_REFPB) ref_next_bank[r] = (ref_next_bank[r] + 1) % 8;
          end
          if (seq_own) error("command while the sequencer owns the slots");
        end
      end
      if (bnk_wr_issue_valid && !(bnk_slot_valid[0] && (bnk_slot_code[3:0] == ARD_CMD_WR ||
          bnk_slot_code[3:0] == ARD_CMD_MWR)))
        error("write issue without WR in slot 0");

      // Free entries on issue, check the reported index
      if (bnk_col_issue_valid) begin
        if (bnk_col_issue_wr) begin
          if (!wq_issued[bnk_col_issue_idx[4:0]] || !wq_valid[bnk_col_issue_idx[4:0]])
            error("issue report for a write entry that did not issue");
          wq_valid[bnk_col_issue_idx[4:0]] = 0;
        end else begin
          if (!rq_issued[bnk_col_issue_idx] || !rq_valid[bnk_col_issue_idx])
            error("issue report for a read entry that did not issue");
          rq_valid[bnk_col_issue_idx] = 0;
        end
      end
      if (bnk_col_drop_valid) drops++;
      if (bnk_col_drop_valid) begin
        if (bnk_col_drop_wr ? wq_issued[bnk_col_drop_idx[4:0]] : rq_issued[bnk_col_drop_idx])
          error("drop report for an issued entry");
      end

      // Follow row events into the hit flags
      for (int s = 0; s < 2; s++) begin
        if (bnk_ev_valid[s]) begin
          int code;
          int r;
          int b;
          code = bnk_ev_code[s*4+:4];
          r = bnk_ev_rank[s];
          b = bnk_ev_bank[s*4+:4];
          for (int q = 0; q < n_rq; q++) begin
            if (rq_valid[q] && rq_rank[q] == r[0]) begin
              if (code == ARD_CMD_ACT && rq_bank[q*4+:4] == b[3:0])
                rq_hit[q] = (rq_row[q*18+:18] == bnk_ev_row[s*18+:18]);
              if ((code == ARD_CMD_PRE && rq_bank[q*4+:4] == b[3:0]) || code == ARD_CMD_PREA ||
                  ((code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR) &&
                   bnk_ev_ap[s] && rq_bank[q*4+:4] == b[3:0]))
                rq_hit[q] = 0;
            end
          end
          for (int w = 0; w < n_wq; w++) begin
            if (wq_valid[w] && wq_rank[w] == r[0]) begin
              if (code == ARD_CMD_ACT && wq_bank[w*4+:4] == b[3:0])
                wq_hit[w] = (wq_row[w*18+:18] == bnk_ev_row[s*18+:18]);
              if ((code == ARD_CMD_PRE && wq_bank[w*4+:4] == b[3:0]) || code == ARD_CMD_PREA ||
                  ((code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR) &&
                   bnk_ev_ap[s] && wq_bank[w*4+:4] == b[3:0]))
                wq_hit[w] = 0;
            end
          end
        end
      end

      // Raise the refresh or a due flag on the edge that registers the command the case waits for
      if (race_ref_rank >= 0 && u_sch.g_rank[0].u_row.entry_go && !u_sch.g_rank[0].u_row.r2_open &&
          !u_sch.g_rank[0].u_row.ref_urgent && ref_covers(race_ref_rank, u_sch.g_rank[0].u_row.r2_bank))
      begin
        ref_owed[race_ref_rank] = ref_limit;
        race_cyc = cyc;
        race_ref_rank = -1;
      end
      if (race_due_entry >= 0 && u_sch.g_rank[0].u_row.entry_go &&
          u_sch.g_rank[0].u_row.r2_open == race_due_pre &&
          u_sch.g_rank[0].u_row.r2_bank == race_due_bank[3:0] &&
          !(u_sch.g_rank[0].u_row.ref_allowed && u_sch.g_rank[0].u_row.ref_urgent &&
            u_sch.g_rank[0].u_row.ref_ready)) begin
        rq_force_due[race_due_entry] = 1;
        rq_unready[race_due_entry] = 0;
        race_cyc = cyc;
        race_due_entry = -1;
      end

      // Pass the priority of an inheriting write to the older read of its line that it waits for, as
      // the queue does. That read is due once its check bytes are valid.
      rq_war = '0;
      for (int w = 0; w < n_wq; w++)
        if (wq_valid[w] && sch_wq_due[w] && wq_wait_rd[w] >= 0) rq_war[wq_wait_rd[w]] = 1;

      // Age entries and raise due and aged flags
      rd_dep_wr = 0;
      wq_blocks = '0;
      rq_dep_valid = '0;
      rq_dep_idx = '0;
      for (int q = 0; q < n_rq; q++) begin
        if (rq_valid[q]) begin
          rq_age_full[q]++;
          if (rq_unready[q] > 0) rq_unready[q]--;
          rq_ready[q] = (rq_unready[q] == 0) && (rq_wait_wr[q] < 0) && (rq_wait_fill[q] < 0);
          if (rq_wait_wr[q] >= 0) begin
            rd_dep_wr = 1;
            wq_blocks[rq_wait_wr[q]] = 1;
            rq_dep_valid[q] = 1;
            rq_dep_idx[q*5+:5] = rq_wait_wr[q][4:0];
          end
          rq_due[q] = ((rq_class[q*2+:2] == ARD_CLASS_RT) && rq_age_full[q] >= rt_deadline) ||
              rq_force_due[q] || (rq_due_ready[q] && rq_ready[q]) ||
              (rq_war[q] && rq_unready[q] == 0 && rq_wait_fill[q] < 0);
          if (rq_due[q] && rq_due_at[q] < 0) rq_due_at[q] = rq_age_full[q];
          if (rq_due[q] && rq_ready[q]) rq_live_seen[q] = 1;
          if (rq_due[q] && !rq_issued[q] && rq_age_full[q] - rq_due_at[q] > DUE_BOUND &&
              rq_age_full[q] - rq_due_at[q] == DUE_BOUND + 1)
          begin
            error($sformatf("due real-time read %0d waits over %0d cycles", q, DUE_BOUND));
            if (verbose) dump_state();
          end
          rq_aged[q] = rq_age_full[q] >= age_limit;
          rq_age[q*8+:8] = age_field(rq_age_full[q]);
        end else begin
          rq_ready[q] = 0;
          rq_due[q] = 0;
          rq_aged[q] = 0;
          rq_force_due[q] = 0;
        end
      end
      for (int w = 0; w < n_wq; w++) begin
        if (wq_valid[w]) begin
          wq_age_full[w]++;
          if (wq_lock_left[w] > 0) wq_lock_left[w]--;
          else if (lock_rate > 0 && !wq_busy_seen[w] && !wq_issued[w] && rnd(1000) < lock_rate)
            wq_lock_left[w] = 1 + rnd(6);
          wq_lock[w] = (wq_lock_left[w] > 0) || (wq_lock_period[w] > 0 &&
              (wq_age_full[w] % wq_lock_period[w]) >= wq_lock_period[w] / 2);
          wq_ready[w] = !wq_lock[w] && (wq_wait_rd[w] < 0);
          wq_aged[w] = wq_age_full[w] >= age_limit;
          wq_age[w*8+:8] = age_field(wq_age_full[w]);
        end else begin
          wq_ready[w] = 0;
          wq_lock[w]  = 0;
          wq_aged[w]  = 0;
        end
      end

      // Note the cycle from which a write can issue for a due read or as a real-time write-back. A
      // write awaited by a due read counts only if it is ready in the cycle after the wait began,
      // because the scheduler registers the wait.
      for (int w = 0; w < n_wq; w++) begin
        bit wb;
        bit awaited;
        wb = wq_src[w*2+:2] == ARD_WSRC_ECCWB && wq_class[w*2+:2] == ARD_CLASS_RT;
        awaited = 0;
        for (int q = 0; q < n_rq; q++) if (rq_valid[q] && rq_due[q] && rq_wait_wr[q] == w) awaited = 1;
        if (wb && wb_ref_blocked(w)) wq_live_cyc[w] = -1;
        else if (wq_valid[w] && !wq_issued[w] && wq_ready[w] && wq_live_cyc[w] < 0) begin
          if (wb) wq_live_cyc[w] = cyc;
          else if (awaited && wq_awaited_q[w]) wq_live_cyc[w] = cyc - 1;
        end
        wq_awaited_q[w] = awaited;
      end

      // Refresh source: one credit per interval, urgent at the limit
      for (int r = 0; r < 2; r++) begin
        if (ref_enable && (r == 0 || csr_two_ranks)) begin
          ref_timer[r]++;
          if (ref_timer[r] >= (ref_pb ? TIM575[ARD_T_REFIPB] : TIM575[ARD_T_REFI])) begin
            ref_timer[r] = 0;
            ref_owed[r]++;
          end
        end
        if (ref_owed[r] > max_owed) max_owed = ref_owed[r];
        if (ref_owed[r] > 8) error($sformatf("rank %0d owes %0d refreshes", r, ref_owed[r]));
        ref_req_set[r] = ref_owed[r] > 0;
        ref_urgent_set[r] = ref_owed[r] >= ref_limit;
        ref_bank_set[r*4+:4] = ref_next_bank[r][3:0];
      end

      // A merge decision sees the busy flags a cycle late, as the queue's own register does
      wq_busy_seen = sch_wq_busy;

      // Lock a write for the cycle in which it is the column candidate, against the queue's own
      // rule, so that the bank unit's final lock check must drop it
      late_next = '0;
      if (late_lock && u_sch.u_col.s2_go && u_sch.u_col.s1_wr_q && rnd(4) == 0) begin
        late_next[u_sch.u_col.s2_wq_idx] = 1;
        late_locks++;
      end
      gen_step();
    end
  end

  // Load one timing set
  bit set200;
  task automatic set_timing();
    csr_tim_act = '0;
    for (int f = 0; f < 30; f++) csr_tim_act[f*16+:16] = set200 ? TIM200[f][15:0] : TIM575[f][15:0];
  endtask

  function automatic int tim(input int field);
    return set200 ? TIM200[field] : TIM575[field];
  endfunction

  task automatic clear_queues();
    rq_valid = '0;
    rq_ready = '0;
    rq_hit = '0;
    rq_rank = '0;
    rq_due = '0;
    rq_aged = '0;
    rq_bank = '0;
    rq_row = '0;
    rq_col = '0;
    rq_class = '0;
    rq_rbl = '0;
    rq_age = '0;
    wq_valid = '0;
    wq_pred_valid = '0;
    wq_pred_idx = '0;
    wq_ready = '0;
    wq_hit = '0;
    wq_rank = '0;
    wq_aged = '0;
    wq_lock = '0;
    wq_blocks = '0;
    rq_dep_valid = '0;
    rq_dep_idx = '0;
    wq_bank = '0;
    wq_row = '0;
    wq_col = '0;
    wq_class = '0;
    wq_wbl = '0;
    wq_src = '0;
    wb_drain = 0;
    wq_mask = '0;
    wq_age = '0;
    rd_dep_wr = 0;
    for (int q = 0; q < n_rq; q++) begin
      rq_wait_wr[q] = -1;
      rq_wait_fill[q] = -1;
      rq_due_ready[q] = 0;
      rq_live_seen[q] = 0;
      rq_unready[q] = 0;
      rq_issued[q]  = 0;
      rq_due_at[q]  = -1;
      rq_force_due[q] = 0;
    end
    for (int w = 0; w < n_wq; w++) begin
      wq_wait_rd[w] = -1;
      wq_lock_left[w] = 0;
      wq_lock_period[w] = 0;
      wq_live_cyc[w] = -1;
      wq_issued[w] = 0;
    end
  endtask

  // Reset with a configuration
  task automatic start(input int org, input int nranks, input int policy, input bit per_bank);
    rst_n = 0;
    gen_mode = 0;
    seq_running_set = 0;
    seq_own_set = 0;
    csr_page_policy = policy[1:0];
    csr_page_timer = 16'd40;
    csr_wr_hi = 6'd24;
    csr_wr_lo = 6'd8;
    csr_rank_group = 8'd16;
    csr_two_ranks = (nranks == 2);
    ranks = nranks;
    csr_bank_org = org[1:0];
    csr_bl32 = 1;
    csr_ref_per_bank = per_bank;
    ref_pb = per_bank;
    set200 = 0;
    set_timing();
    clear_queues();
    ref_req_set = 0;
    ref_urgent_set = 0;
    ref_bank_set = 0;
    ref_enable = 0;
    ref_limit = 8;
    max_owed = 0;
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < 16; b++) ref_busy_until[r][b] = -10;
      ref_owed[r] = 0;
      ref_timer[r] = (r == 1) ? TIM575[ARD_T_REFI] / 2 : 0;
      ref_next_bank[r] = 0;
    end
    rt_deadline = 64;
    age_limit = 256;
    age_step = 1;
    max_due_wait = 0;
    lock_rate = 0;
    inserted = 0;
    issued = 0;
    drops = 0;
    late_lock = 0;
    late_locks = 0;
    race_ref_rank = -1;
    race_due_entry = -1;
    race_cyc = -1;
    gen_rows = 4;
    rt_percent = 0;
    raw_percent = 0;
    seq_addr = 0;
    for (int s = 0; s < 4; s++) stream_addr[s] = 0;
    gen_count = 0;
    trace_code.delete();
    trace_rank.delete();
    trace_bank.delete();
    trace_row.delete();
    trace_ap.delete();
    trace_cyc.delete();
    trace_tag.delete();
    id_issue_cyc.delete();
    u_chk.clear();
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);
    #1;
    seq_running_set = 1;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
    #1;
  endtask

  // Print the queue and bank state after a hang
  task automatic dump_state();
    $display("  write mode %0d, rank %0d, open banks %h", u_sch.u_col.wr_mode_q,
             u_sch.u_col.cur_rank_q, bnk_open);
    for (int q = 0; q < n_rq; q++)
      if (rq_valid[q])
        $display(
            "  rd %2d r%0d b%2d row %0d hit %0d ready %0d due %0d wait %0d fill %0d busy %0d",
            q,
            rq_rank[q],
            rq_bank[q*4+:4],
            rq_row[q*18+:18],
            rq_hit[q],
            rq_ready[q],
            rq_due[q],
            rq_wait_wr[q],
            rq_wait_fill[q],
            sch_rq_busy[q]
        );
    for (int w = 0; w < n_wq; w++)
      if (wq_valid[w])
        $display(
            "  wr %2d r%0d b%2d row %0d hit %0d ready %0d blocks %0d wait %0d busy %0d",
            w,
            wq_rank[w],
            wq_bank[w*4+:4],
            wq_row[w*18+:18],
            wq_hit[w],
            wq_ready[w],
            wq_blocks[w],
            wq_wait_rd[w],
            sch_wq_busy[w]
        );
    for (int b = 0; b < 32; b++)
      if (bnk_open[b]) $display("  bank %0d open row %0d", b, bnk_open_row[b*18+:18]);
  endtask

  // Stop traffic and wait for both queues to empty
  task automatic drain();
    int n;
    gen_mode = 0;
    n = 0;
    while ((rq_valid != 0 || wq_valid != 0) && n < DRAIN_LIMIT) begin
      @(negedge clk);
      n++;
    end
    #1;
    if (rq_valid != 0 || wq_valid != 0) begin
      error($sformatf(
            "queues not drained: %0d reads %0d writes", $countones(rq_valid), $countones(wq_valid)
            ));
      dump_state();
    end
    if (inserted != issued) error($sformatf("inserted %0d, issued %0d", inserted, issued));
    n = 0;
    while (!bnk_idle && n < 1000) begin
      @(negedge clk);
      n++;
    end
    #1;
    if (!bnk_idle) error("bank unit not idle after the queues drained");
  endtask

  // Close a test and count it
  task automatic finish(input string name);
    int errs;
    errs = errors + u_chk.errors;
    if (errs == 0) begin
      passed++;
      $display("PASS %s (%0d commands checked)", name, trace_code.size());
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errs);
    end
    errors = 0;
    u_chk.errors = 0;
  endtask

  function automatic int find_cmd(input int code, input int r, input int b, input longint after);
    for (int k = 0; k < trace_code.size(); k++) begin
      if (trace_code[k] == code && trace_rank[k] == r && trace_bank[k] == b && trace_cyc[k] > after)
        return k;
    end
    return -1;
  endfunction

  // Insert from a test, holding the generator off until an entry is free
  task automatic put_read_now(output int i, input int r, input int b, input int row, input int col,
                              input int cls);
    int mode;
    mode = gen_mode;
    gen_mode = 0;
    i = free_rq();
    while (i < 0) begin
      wait_cycles(1);
      i = free_rq();
    end
    put_read(i, r, b, row, col, cls, 0);
    gen_mode = mode;
  endtask

  task automatic put_write_now(output int i, input int r, input int b, input int row, input int col,
                               input bit partial);
    int mode;
    mode = gen_mode;
    gen_mode = 0;
    i = free_wq();
    while (i < 0) begin
      wait_cycles(1);
      i = free_wq();
    end
    put_write(i, r, b, row, col, ARD_CLASS_BE, partial);
    gen_mode = mode;
  endtask

  // Measure data-bus use over a window of steady traffic
  // Count row offers that repeat a PRE or ACT issued for their rank in one of the two cycles before
  longint row_repeats = 0;
  int issued_code[2][2];
  int issued_bank[2][2];
  int issued_row[2][2];
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < 2; r++) for (int a = 0; a < 2; a++) issued_code[r][a] = ARD_CMD_NOP;
    end else begin
      for (int r = 0; r < 2; r++) begin
        int code;
        code = sch_row_code[r*4+:4];
        if (sch_row_valid[r] && (code == ARD_CMD_ACT || code == ARD_CMD_PRE))
          for (int a = 0; a < 2; a++)
            if (issued_code[r][a] == code && issued_bank[r][a] == sch_row_bank[r*4+:4] &&
                (code == ARD_CMD_PRE || issued_row[r][a] == sch_row_row[r*18+:18]))
              row_repeats++;
        issued_code[r][1] = issued_code[r][0];
        issued_bank[r][1] = issued_bank[r][0];
        issued_row[r][1] = issued_row[r][0];
        issued_code[r][0] = ARD_CMD_NOP;
      end
      for (int s = 0; s < 2; s++) begin
        if (bnk_slot_valid[s] && (bnk_slot_code[s*4+:4] == ARD_CMD_ACT || bnk_slot_code[s*4+:4] == ARD_CMD_PRE)) begin
          issued_code[bnk_slot_rank[s]][0] = bnk_slot_code[s*4+:4];
          issued_bank[bnk_slot_rank[s]][0] = bnk_slot_bank[s*4+:4];
          issued_row[bnk_slot_rank[s]][0] = bnk_slot_row[s*18+:18];
        end
      end
    end
  end

  task automatic measure(input string name, input int mode, input int cycles, input int target);
    longint rd0, wr0, rep0;
    real util;
    gen_mode = mode;
    wait_cycles(2000);
    rd0 = u_chk.n_rd;
    wr0 = u_chk.n_wr;
    rep0 = row_repeats;
    wait_cycles(cycles);
    util = 100.0 * real'((u_chk.n_rd - rd0 + u_chk.n_wr - wr0) * 4) / real'(cycles);
    $display("  %s: data-bus utilization %0.1f%% (%0d reads, %0d writes, target %0d%%), %0d repeated row offers",
             name, util, u_chk.n_rd - rd0, u_chk.n_wr - wr0, target, row_repeats - rep0);
    if (util < target) error($sformatf("%s utilization below %0d%%", name, target));
    // Streams of best-effort reads have no due, aged or low-latency entry, so an issued PRE or ACT must
    // not come back in the two offers after its issue. Another read of the row just opened can still
    // repeat its ACT once before the hit flags show the row, so 1 repeat per 100 reads is allowed.
    if (mode == 4 && (row_repeats - rep0) * 100 > u_chk.n_rd - rd0)
      error($sformatf("%s: %0d row offers repeat a command issued in the two cycles before", name,
                      row_repeats - rep0));
    drain();
  endtask

  // Directed: a partial write then a read of the same line on an idle controller
  task automatic test_direction();
    int w, q;
    $display("TEST direction: read waiting on a write below the watermark");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    put_write_now(w, 0, 3, 7, 10, 1);
    put_read_now(q, 0, 3, 7, 10, ARD_CLASS_BE);
    wait_cycles(200);
    if (!wq_issued[w]) error("blocking write never issued");
    if (!rq_issued[q]) error("dependent read never issued");
    else if (rq_issue_cyc[q] < wq_issue_cyc[w]) error("read passed the write it depends on");
    // Write-then-read and read-then-rewrite streams with other reads eligible
    for (int n = 0; n < 40; n++) begin
      int b;
      b = rnd(16);
      put_write_now(w, 0, b, 1, 2 * n, 0);
      put_read_now(q, 0, b, 1, 2 * n, ARD_CLASS_BE);
      put_read_now(q, 0, (b + 1) % 16, 1, 2 * n + 1, ARD_CLASS_BE);
      wait_cycles(6);
    end
    for (int n = 0; n < 40; n++) begin
      int b;
      b = rnd(16);
      put_read_now(q, 0, b, 2, 2 * n, ARD_CLASS_BE);
      put_write_now(w, 0, b, 2, 2 * n, 1);
      put_read_now(q, 0, (b + 3) % 16, 2, 2 * n + 1, ARD_CLASS_BE);
      wait_cycles(6);
    end
    drain();
    finish("direction");
  endtask

  // Directed: a hit read on an idle controller reaches the slot two cycles after its entry
  task automatic test_latency();
    int q, k;
    longint t_ins;
    $display("TEST idle page-hit pick latency");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    put_read_now(q, 0, 9, 3, 0, ARD_CLASS_BE);
    wait_cycles(100);
    put_read_now(q, 0, 9, 3, 2, ARD_CLASS_BE);
    t_ins = cyc;
    wait_cycles(20);
    k = find_cmd(ARD_CMD_RD, 0, 9, t_ins - 1);
    if (k < 0) error("hit read not issued");
    else begin
      // The entry is visible from cycle t_ins, so its RD must be in the slot at t_ins + 2
      $display("  RD in the slot %0d cycles after the entry appears", trace_cyc[k] - t_ins);
      if (trace_cyc[k] - t_ins != 2) error("pick pipeline adds cycles on an idle queue");
    end
    drain();
    finish("latency");
  endtask

  // Directed: the first rank group after reset. Rank 0's reads are queued first and rank 1's a few
  // cycles later, so rank 1 has ready hits while rank 0 still has many. RANK_GROUP is "column
  // commands kept on one rank before a switch", so rank 0 must keep exactly RANK_GROUP RDs before
  // the first RD of rank 1, as in every later group.
  task automatic test_first_group();
    int q, k_first, n_before, grp;
    $display("TEST first rank group after reset");
    start(ARD_ORG_BG, 2, ARD_PAGE_OPEN, 0);
    grp = 6;
    csr_rank_group = grp[7:0];
    age_limit = 100000;
    for (int n = 0; n < 16; n++) put_read_now(q, 0, 4, 11, 2 * n, ARD_CLASS_BE);
    wait_cycles(6);
    for (int n = 0; n < 16; n++) put_read_now(q, 1, 6, 13, 2 * n, ARD_CLASS_BE);
    wait_cycles(200);
    k_first = -1;
    n_before = 0;
    for (int k = 0; k < trace_code.size(); k++) begin
      if (trace_code[k] != ARD_CMD_RD) continue;
      if (trace_rank[k] == 1) begin
        k_first = k;
        break;
      end
      n_before++;
    end
    if (k_first < 0) error("no RD of rank 1");
    else begin
      $display("  %0d RDs of rank 0 before the first RD of rank 1, rank group %0d", n_before, grp);
      if (n_before != grp) error("first rank group after reset is not RANK_GROUP column commands");
    end
    drain();
    finish("first_group");
  endtask

  // Directed: a due read on rank 1 ends rank 0's group
  task automatic test_rank_group();
    int q, rt;
    longint t_due;
    int others_after;
    $display("TEST rank group ended by a due real-time read");
    start(ARD_ORG_BG, 2, ARD_PAGE_OPEN, 0);
    csr_rank_group = 8'd64;
    rt_deadline = 30;
    // Open the rows first so every entry is a hit
    put_read_now(q, 0, 0, 5, 0, ARD_CLASS_BE);
    put_read_now(q, 1, 2, 9, 0, ARD_CLASS_BE);
    wait_cycles(80);
    for (int n = 0; n < 48; n++) put_read_now(q, 0, n % 4, 5, 2 * (n % 32) + 2, ARD_CLASS_BE);
    put_read_now(rt, 1, 2, 9, 4, ARD_CLASS_RT);
    wait_cycles(rt_deadline + 1);
    t_due = cyc;
    wait_cycles(60);
    if (!rq_issued[rt]) error("due read on the other rank not issued");
    else begin
      others_after = 0;
      for (int k = 0; k < n_rq; k++)
      if (rq_valid[k] && !rq_issued[k] && rq_rank[k] == 0) others_after++;
      $display("  due read issued %0d cycles after its deadline, %0d rank 0 reads still queued",
               rq_issue_cyc[rt] - t_due, others_after);
      if (rq_issue_cyc[rt] - t_due > 20) error("rank group not ended promptly");
      if (others_after == 0) error("rank 0 ran out of work, so the group end was not tested");
    end
    drain();
    finish("rank_group");
  endtask

  // Directed: two due reads to different rows of one bank
  task automatic test_two_due();
    int a, b2;
    longint t0, id_a, id_b;
    $display("TEST two due real-time reads to different rows of one bank");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    rt_deadline = 1;
    gen_rows = 64;
    rt_percent = 0;
    gen_mode = 2;
    wait_cycles(300);
    put_read_now(a, 0, 6, 100, 0, ARD_CLASS_RT);
    id_a = rq_id[a];
    put_read_now(b2, 0, 6, 200, 2, ARD_CLASS_RT);
    id_b = rq_id[b2];
    t0   = cyc;
    wait_cycles(DUE_BOUND);
    if (!id_issue_cyc.exists(id_a) || !id_issue_cyc.exists(id_b)) begin
      error("a due read to a shared bank was not served");
      for (int k = 0; k < trace_code.size(); k++)
      if (trace_cyc[k] >= t0 && trace_bank[k] == 6)
        $display("  cycle %0d code %0d row %0d", trace_cyc[k] - t0, trace_code[k], trace_row[k]);
      dump_state();
    end else
      $display(
          "  served %0d and %0d cycles after insertion",
          id_issue_cyc[id_a] - t0,
          id_issue_cyc[id_b] - t0
      );
    drain();
    finish("two_due");
  endtask

  // Directed: two due reads to one row under a stream of younger hits to the same bank group,
  // BL16 with tCCD_L above the burst, so the pick spacing alone would offer reads too early
  task automatic test_due_ccd();
    int q, a, b2;
    longint t0, id_a, id_b, t_last;
    int overtaken;
    $display("TEST due reads under same-group traffic, BG, BL16, tCCD_L %0d", TIM575[ARD_T_CCDL]);
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    csr_bl32 = 0;
    rt_deadline = 1;
    // Open one row in two banks of bank group 2
    put_read_now(q, 0, 2, 7, 0, ARD_CLASS_BE);
    put_read_now(q, 0, 6, 7, 0, ARD_CLASS_BE);
    wait_cycles(80);
    for (int n = 0; n < 4; n++) begin
      put_read_now(q, 0, (n % 2) ? 6 : 2, 7, 2 * n + 2, ARD_CLASS_BE);
      wait_cycles(1);
    end
    put_read_now(a, 0, 2, 7, 40, ARD_CLASS_RT);
    id_a = rq_id[a];
    put_read_now(b2, 0, 2, 7, 42, ARD_CLASS_RT);
    id_b = rq_id[b2];
    t0   = cyc;
    for (int n = 0; n < 40; n++) begin
      wait_cycles(1);
      put_read_now(q, 0, (n % 2) ? 6 : 2, 7, (2 * n + 10) % 64, ARD_CLASS_BE);
    end
    wait_cycles(40);
    if (!id_issue_cyc.exists(id_a) || !id_issue_cyc.exists(id_b)) begin
      error("a due read was not served");
      dump_state();
    end else begin
      t_last = (id_issue_cyc[id_a] > id_issue_cyc[id_b]) ? id_issue_cyc[id_a] : id_issue_cyc[id_b];
      overtaken = 0;
      foreach (id_issue_cyc[id]) if (id > id_b && id_issue_cyc[id] < t_last) overtaken++;
      $display("  due reads issued %0d and %0d cycles after insertion, %0d younger reads before",
               id_issue_cyc[id_a] - t0, id_issue_cyc[id_b] - t0, overtaken);
      // Both need the pick pipeline plus one tCCD_L spacing each behind the read in flight
      if (t_last - t0 > DUE_CCD_BOUND)
        error($sformatf("due reads took over %0d cycles", DUE_CCD_BOUND));
      if (overtaken != 0) error("a younger best-effort read overtook a due read");
    end
    drain();
    finish("due_ccd");
  endtask

  // Directed: a precharge-all offered during tRFCab must wait for the refresh to end
  task automatic test_prea_rfc();
    int n;
    int gap;
    $display("TEST precharge-all during an all-bank refresh, bank unit alone");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    solo_row_code  = ARD_CMD_REFAB;
    solo_row_valid = 1;
    #1;
    n = 0;
    while (!(solo_slot_valid[0] && solo_slot_code[3:0] == ARD_CMD_REFAB) && n < 50) begin
      wait_cycles(1);
      n++;
    end
    if (n == 50) error("REFAB not issued on an idle rank");
    // Offer PREA from the cycle after the REFAB until it issues
    wait_cycles(1);
    solo_row_code = ARD_CMD_PREA;
    #1;
    gap = 1;
    while (!(solo_slot_valid[0] && solo_slot_code[3:0] == ARD_CMD_PREA) && gap < 400) begin
      wait_cycles(1);
      gap++;
    end
    solo_row_valid = 0;
    $display("  PREA issued %0d cycles after REFAB (tRFCab %0d)", gap, TIM575[ARD_T_RFCAB]);
    if (gap < TIM575[ARD_T_RFCAB]) error("PREA issued during tRFCab");
    else if (gap != TIM575[ARD_T_RFCAB]) error("PREA held past tRFCab");
    wait_cycles(2);
    finish("prea_rfc");
  endtask

  // Offer one command to the bank unit alone until it issues, and return its issue cycle
  task automatic solo_issue(input int code, input bit ap, output longint at);
    int n;
    if (code == ARD_CMD_ACT) begin
      solo_row_code  = code[3:0];
      solo_row_valid = 1;
    end else begin
      solo_col_wr    = (code == ARD_CMD_WR);
      solo_col_ap    = ap;
      solo_col_valid = 1;
    end
    #1;
    at = -1;
    n  = 0;
    while (at < 0 && n < SOLO_LIMIT) begin
      if ((solo_slot_valid[0] && solo_slot_code[3:0] == code[3:0]) ||
          (solo_slot_valid[1] && solo_slot_code[7:4] == code[3:0]))
        at = cyc;
      wait_cycles(1);
      n++;
    end
    solo_row_valid = 0;
    solo_col_valid = 0;
    solo_col_ap = 0;
    if (at < 0) error($sformatf("command %0d not issued within %0d cycles", code, SOLO_LIMIT));
  endtask

  function automatic int tim_now(input int field);
    return int'(csr_tim_act[field*16+:16]);
  endfunction

  // Move the earliest cycle up to one timing rule. A distance past the counter limit is timed as
  // the limit, as the interface specification states for over-limit timing sets.
  task automatic rule_from(inout longint earliest, input longint from, input int distance);
    longint bound;
    bound = from + ((distance > DIST_MAX) ? DIST_MAX : distance);
    if (bound > earliest) earliest = bound;
  endtask

  // Directed: auto-precharge sums past the 10-bit limit hold the next ACT for 1,024 cycles
  task automatic test_ap_limit();
    longint t_act, t_wr, t_rd, t_next, earliest;
    int burst;
    int ras_sum, wr_sum;
    $display("TEST auto-precharge distances past the counter limit, bank unit alone");
    burst = 4;

    // Close the bank by a RD with auto-precharge, with RAS + RPPB past the limit
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    csr_tim_act[ARD_T_RAS*16+:16] = 16'd1000;
    csr_tim_act[ARD_T_RPPB*16+:16] = 16'd100;
    csr_tim_act[ARD_T_RC*16+:16] = 16'd1010;
    wait_cycles(4);
    solo_issue(ARD_CMD_ACT, 0, t_act);
    solo_issue(ARD_CMD_RD, 1, t_rd);
    solo_issue(ARD_CMD_ACT, 0, t_next);

    // Check the second ACT against RC and the auto-precharge rule
    ras_sum  = tim_now(ARD_T_RAS) + tim_now(ARD_T_RPPB);
    earliest = t_act;
    rule_from(earliest, t_act, tim_now(ARD_T_RC));
    rule_from(earliest, t_act, ras_sum);
    rule_from(earliest, t_rd, burst + tim_now(ARD_T_RTP) + tim_now(ARD_T_RPPB));
    $display("  RAS + RPPB %0d: RD at +%0d, next ACT at +%0d, earliest allowed +%0d", ras_sum,
             t_rd - t_act, t_next - t_act, earliest - t_act);
    if (t_next >= 0 && t_next < earliest)
      error($sformatf("ACT %0d cycles early with RAS + RPPB past the limit", earliest - t_next));

    // Write, then read with auto-precharge, with WDLAT + B + WR + RPPB past the limit
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    csr_tim_act[ARD_T_WDLAT*16+:16] = 16'd17;
    csr_tim_act[ARD_T_WR*16+:16] = 16'd1003;
    csr_tim_act[ARD_T_RPPB*16+:16] = 16'd100;
    csr_tim_act[ARD_T_RAS*16+:16] = 16'd20;
    csr_tim_act[ARD_T_RTP*16+:16] = 16'd5;
    wait_cycles(4);
    solo_issue(ARD_CMD_ACT, 0, t_act);
    solo_issue(ARD_CMD_WR, 0, t_wr);

    // Offer the RD only once tWTR has passed, as the scheduler does
    while (cyc < t_wr + tim_now(ARD_T_WDLAT) + burst + tim_now(ARD_T_WTRL)) wait_cycles(1);
    solo_issue(ARD_CMD_RD, 1, t_rd);
    solo_issue(ARD_CMD_ACT, 0, t_next);

    // Check the second ACT, with the write recovery carried into the auto-precharge
    wr_sum   = tim_now(ARD_T_WDLAT) + burst + tim_now(ARD_T_WR) + tim_now(ARD_T_RPPB);
    earliest = t_act;
    rule_from(earliest, t_act, tim_now(ARD_T_RC));
    rule_from(earliest, t_act, tim_now(ARD_T_RAS) + tim_now(ARD_T_RPPB));
    rule_from(earliest, t_wr, wr_sum);
    rule_from(earliest, t_rd, burst + tim_now(ARD_T_RTP) + tim_now(ARD_T_RPPB));
    $display("  WDLAT + B + WR + RPPB %0d: WR at +%0d, RD at +%0d, next ACT at +%0d, earliest +%0d",
             wr_sum, t_wr - t_act, t_rd - t_act, t_next - t_act, earliest - t_act);
    if (t_next >= 0 && t_next < earliest)
      error($sformatf("ACT %0d cycles early with WDLAT + B + WR + RPPB past the limit",
                      earliest - t_next));
    finish("ap_limit");
  endtask

  // Wait until the entry with the given insert number has issued
  task automatic wait_id(input longint id, input int limit);
    int n;
    n = 0;
    while (!id_issue_cyc.exists(id) && n < limit) begin
      wait_cycles(1);
      n++;
    end
    if (!id_issue_cyc.exists(id))
      error($sformatf("entry %0d not issued within %0d cycles", id, limit));
  endtask

  // Index of the first column command with auto-precharge to a bank after a cycle
  function automatic int find_ap(input int r, input int b, input longint after);
    for (int k = 0; k < trace_code.size(); k++) begin
      if (trace_ap[k] && trace_rank[k] == r && trace_bank[k] == b && trace_cyc[k] > after &&
          trace_code[k] != ARD_CMD_ACT && trace_code[k] != ARD_CMD_PRE)
        return k;
    end
    return -1;
  endfunction

  // Directed: a RD with auto-precharge soon after a WR or MWR of its row, then an ACT of another
  // row of the bank, which the write recovery holds back past the RD's own close
  task automatic test_wr_recovery(input bit bl32);
    int w, q, b;
    longint id_w;
    $display("TEST write recovery carried into the auto-precharge of a later RD, BL%0d",
             bl32 ? 32 : 16);
    start(ARD_ORG_BG, 1, ARD_PAGE_CLOSED, 0);
    csr_bl32 = bl32;
    wait_cycles(4);
    for (int n = 0; n < 8; n++) begin
      b = (5 * n + 2) % 16;

      // The read of the written line waits for the write, so the WR leaves the row open
      put_write_now(w, 0, b, 10, 2 * n, n % 2 == 1);
      id_w = wq_id[w];
      put_read_now(q, 0, b, 10, 2 * n, ARD_CLASS_BE);
      wait_id(id_w, 200);

      // Queue a miss at once, so that its ACT follows the auto-precharge as early as allowed
      put_read_now(q, 0, b, 11, 2 * n, ARD_CLASS_BE);
      wait_cycles(60);
    end
    drain();
    $display("  %0d auto-precharges held back by an earlier write, %0d ACTs on that bound",
             u_chk.n_ap_wr_bind, u_chk.n_ap_wr_tight);
    if (u_chk.n_ap_wr_tight == 0)
      error("no ACT on the write recovery bound of an auto-precharge, so the rule was not reached");
    finish(bl32 ? "wr_recovery_bl32" : "wr_recovery_bl16");
  endtask

  // Check the ACT that follows an auto-precharge against the capped bound of each distance
  task automatic limit_act(input string what, input int b, input longint t0, input longint t_wr);
    int k_act, k_ap, k_next;
    longint earliest;
    int burst;
    burst = 4;
    k_act = find_cmd(ARD_CMD_ACT, 0, b, t0);
    k_ap = find_ap(0, b, t0);
    if (k_act < 0 || k_ap < 0) begin
      error($sformatf("%s: no ACT or no auto-precharge to bank %0d", what, b));
      return;
    end
    k_next = find_cmd(ARD_CMD_ACT, 0, b, trace_cyc[k_ap]);
    if (k_next < 0) begin
      error($sformatf("%s: no ACT after the auto-precharge", what));
      return;
    end
    earliest = trace_cyc[k_act];
    rule_from(earliest, trace_cyc[k_act], tim_now(ARD_T_RC));
    rule_from(earliest, trace_cyc[k_act], tim_now(ARD_T_RAS) + tim_now(ARD_T_RPPB));
    if (trace_code[k_ap] == ARD_CMD_RD)
      rule_from(earliest, trace_cyc[k_ap], burst + tim_now(ARD_T_RTP) + tim_now(ARD_T_RPPB));
    else
      rule_from(earliest, trace_cyc[k_ap], tim_now(ARD_T_WDLAT) + burst + tim_now(ARD_T_WR) +
                tim_now(ARD_T_RPPB));
    if (t_wr >= 0)
      rule_from(earliest, t_wr, tim_now(ARD_T_WDLAT) + burst + tim_now(ARD_T_WR) +
                tim_now(ARD_T_RPPB));
    $display("  %s: from the ACT, auto-precharge at +%0d, next ACT at +%0d, bound +%0d", what,
             trace_cyc[k_ap] - trace_cyc[k_act], trace_cyc[k_next] - trace_cyc[k_act],
             earliest - trace_cyc[k_act]);
    if (trace_cyc[k_next] < earliest)
      error($sformatf("%s: next ACT %0d cycles before the capped bound", what,
                      earliest - trace_cyc[k_next]));
  endtask

  // Directed: distances past the limit of 1,024 cycles through the scheduler, checked by the
  // timing checker, which caps each distance as the bank unit must
  // Write row 5 of a bank without auto-precharge, read the written line, then queue a miss of row 6
  // and give the commands time past the distance limit
  task automatic write_read_miss(input int b);
    int w, q;
    put_write_now(w, 0, b, 5, 0, 0);
    put_read_now(q, 0, b, 5, 0, ARD_CLASS_BE);
    wait_id(rq_id[q], 200);
    put_read_now(q, 0, b, 6, 0, ARD_CLASS_BE);
    wait_cycles(1100);
  endtask

  task automatic test_dist_limit();
    int w, q;
    int k_wr, k_pre;
    longint id_w, id_q, t0, t_wr;
    int burst;
    $display("TEST distances past the counter limit through the scheduler");
    burst = 4;

    // Open page: WR + WDLAT + B + WR past the limit, then a PRE for a miss
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    csr_tim_act[ARD_T_WR*16+:16] = 16'd1100;
    wait_cycles(4);
    t0 = cyc;
    write_read_miss(3);
    k_wr  = find_cmd(ARD_CMD_WR, 0, 3, t0);
    k_pre = find_cmd(ARD_CMD_PRE, 0, 3, t0);
    if (k_wr < 0 || k_pre < 0) error("limit_wr_pre: no WR or no PRE");
    else begin
      $display("  WR to PRE: PRE %0d cycles after the WR, WDLAT + B + WR %0d, limit %0d",
               trace_cyc[k_pre] - trace_cyc[k_wr],
               tim_now(ARD_T_WDLAT) + burst + tim_now(ARD_T_WR), DIST_MAX);
      if (trace_cyc[k_pre] - trace_cyc[k_wr] < DIST_MAX)
        error("limit_wr_pre: PRE before the capped bound");
    end
    drain();
    if (u_chk.n_capped_tight == 0)
      error("no command on a capped bound, so the cap was not reached");
    finish("limit_wr_pre");

    // Closed page: auto-precharge sums past the limit
    start(ARD_ORG_BG, 1, ARD_PAGE_CLOSED, 0);
    csr_tim_act[ARD_T_WR*16+:16] = 16'd1003;
    csr_tim_act[ARD_T_RAS*16+:16] = 16'd1000;
    csr_tim_act[ARD_T_RC*16+:16] = 16'd1010;
    csr_tim_act[ARD_T_RPPB*16+:16] = 16'd100;
    wait_cycles(4);

    // WR with auto-precharge, alone in its row
    t0 = cyc;
    put_write_now(w, 0, 2, 5, 0, 0);
    id_w = wq_id[w];
    wait_id(id_w, 200);
    put_read_now(q, 0, 2, 6, 0, ARD_CLASS_BE);
    wait_cycles(1100);
    limit_act("limit_wr_ap", 2, t0, -1);

    // WR without auto-precharge, then a RD of the line with it
    t0 = cyc;
    write_read_miss(6);
    k_wr = find_cmd(ARD_CMD_WR, 0, 6, t0);
    t_wr = (k_wr < 0) ? -1 : trace_cyc[k_wr];
    if (k_wr < 0 || trace_ap[k_wr]) error("limit_wr_rd_ap: no WR without auto-precharge");
    limit_act("limit_wr_rd_ap", 6, t0, t_wr);

    // RD with auto-precharge, held by RAS + RPPB
    t0 = cyc;
    put_read_now(q, 0, 10, 5, 0, ARD_CLASS_BE);
    id_q = rq_id[q];
    wait_id(id_q, 200);
    put_read_now(q, 0, 10, 6, 0, ARD_CLASS_BE);
    wait_cycles(1100);
    limit_act("limit_ras_ap", 10, t0, -1);
    drain();
    $display("  %0d distances capped at the limit, %0d commands on a capped bound",
             u_chk.n_capped, u_chk.n_capped_tight);
    if (u_chk.n_capped_tight == 0)
      error("no command on a capped bound, so the cap was not reached");
    finish("limit_ap");
  endtask

  // Open bank 5's row 10, queue a due read of it behind a blocking write that stays locked for a
  // number of cycles, and queue six aged misses to row 20 of the same bank behind it
  task automatic hold_due_read(output int q, output int d, output int w, input int lock);
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    age_limit   = 1;
    rt_deadline = 1;
    put_read_now(q, 0, 5, 10, 0, ARD_CLASS_BE);
    wait_cycles(60);
    put_write_now(w, 0, 5, 10, 4, 0);
    wq_lock_left[w] = lock;
    put_read_now(d, 0, 5, 10, 4, ARD_CLASS_RT);
    for (int n = 0; n < 6; n++) put_read_now(q, 0, 5, 20, 2 * n + 8, ARD_CLASS_BE);
  endtask

  // Directed: a due read whose blocker cannot issue holds no row, so the aged misses of its bank
  // go ahead. Once the blocker can issue, the bench's row check keeps the row to the due read's RD.
  task automatic test_due_ban();
    int q, d, w, n_before;
    longint t_free, id_d;
    $display("TEST due read keeps its bank only once its blocker can issue");
    hold_due_read(q, d, w, 200);
    id_d = rq_id[d];
    while (!wq_ready[w] && cyc < 100000) wait_cycles(1);
    t_free = cyc;
    n_before = 0;
    for (int k = 0; k < trace_code.size(); k++)
      if (trace_code[k] == ARD_CMD_RD && trace_bank[k] == 5 && trace_row[k] == 20) n_before++;
    $display("  %0d RDs of the aged misses while the blocker was locked", n_before);
    if (n_before == 0) error("bank held for a due read whose blocker cannot issue");
    wait_cycles(B0_575);
    if (!id_issue_cyc.exists(id_d)) error($sformatf("due read not issued %0d cycles after its blocker was freed", B0_575));
    else $display("  due read issued %0d cycles after its blocker was freed, bound %0d", id_issue_cyc[id_d] - t_free, B0_575);
    drain();
    finish("due_ban");
  endtask

  // Directed: a read falls due as a miss to a bank whose open row has a queue of hits that are not
  // due. From the cycle after it falls due those hits take no RD on its bank, so its PRE is not
  // pushed out by their read-to-precharge time.
  task automatic test_due_col_hold();
    int q, d;
    int k_pre;
    int late_rd;
    longint t0, id_d;
    $display("TEST hits that are not due take no RD on the bank of a due miss");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    age_limit   = 100000;
    rt_deadline = 0;
    put_read_now(q, 0, 5, 10, 0, ARD_CLASS_BE);
    wait_cycles(60);

    // Queue hits to the open row, then the due miss
    for (int n = 0; n < 16; n++) put_read_now(q, 0, 5, 10, 2 * n + 2, ARD_CLASS_BE);
    put_read_now(d, 0, 5, 20, 0, ARD_CLASS_RT);
    id_d = rq_id[d];
    t0 = cyc;
    wait_cycles(300);

    // Count the RDs of the open row after the pick pipeline, before the due read's PRE
    k_pre = find_cmd(ARD_CMD_PRE, 0, 5, t0);
    late_rd = 0;
    for (int k = 0; k < trace_code.size(); k++) begin
      if (trace_code[k] == ARD_CMD_RD && trace_bank[k] == 5 && trace_row[k] == 10 &&
          trace_cyc[k] > t0 + PICK_BOUND && (k_pre < 0 || trace_cyc[k] < trace_cyc[k_pre]))
        late_rd++;
    end
    if (k_pre < 0) error("no PRE for the due read");
    else if (!id_issue_cyc.exists(id_d)) error("due read not issued");
    else begin
      $display("  PRE %0d and RD %0d cycles after the read fell due, %0d RDs of the open row after %0d cycles",
               trace_cyc[k_pre] - t0, id_issue_cyc[id_d] - t0, late_rd, PICK_BOUND);
      if (late_rd != 0) error($sformatf("%0d RDs of hits that are not due went ahead of the due miss", late_rd));
    end
    drain();
    finish("due_col_hold");
  endtask

  // Directed: with two ranks, the hits that a due miss holds on its bank do not keep the column
  // picker on their rank, so the other rank's hits go while the due read waits for its row
  task automatic test_due_hold_rank();
    int q, d;
    int k_rd;
    longint t0;
    $display("TEST hits held by a due miss leave the data bus to the other rank");
    start(ARD_ORG_BG, 2, ARD_PAGE_OPEN, 0);
    csr_rank_group = 8'd64;
    age_limit   = 100000;
    rt_deadline = 0;
    put_read_now(q, 1, 3, 10, 0, ARD_CLASS_BE);
    put_read_now(q, 0, 5, 10, 0, ARD_CLASS_BE);
    wait_cycles(60);

    // Keep rank 0 busy with hits, queue hits of rank 1, then the due miss of rank 0
    for (int n = 0; n < 16; n++) put_read_now(q, 0, 5, 10, 2 * n + 2, ARD_CLASS_BE);
    wait_cycles(8);
    for (int n = 0; n < 8; n++) put_read_now(q, 1, 3, 10, 2 * n + 2, ARD_CLASS_BE);
    put_read_now(d, 0, 5, 20, 0, ARD_CLASS_RT);
    t0 = cyc;
    wait_cycles(300);

    // Expect a rank 1 RD within the pick pipeline, one burst and the rank switch
    k_rd = find_cmd(ARD_CMD_RD, 1, 3, t0);
    if (k_rd < 0) error("no RD of rank 1 after the read fell due");
    else begin
      $display("  first RD of rank 1 %0d cycles after the read fell due, bound %0d", trace_cyc[k_rd] - t0,
               PICK_BOUND + 4 + TIM575[ARD_T_RKRD]);
      if (trace_cyc[k_rd] - t0 > PICK_BOUND + 4 + TIM575[ARD_T_RKRD])
        error("rank 1 waited behind hits that the due miss holds");
    end
    if (!rq_issued[d]) error("due read not issued");
    drain();
    finish("due_hold_rank");
  endtask

  // Directed: aged misses that a due read bans take no part in the row pick, so a younger read of
  // their group of eight, to another bank, gets its ACT within the pick pipeline. The due read could
  // issue and then lost its ready flag, as under the read hold after a PHY fault, and keeps its ban.
  task automatic test_ban_others();
    int q, d, x;
    int k_act;
    longint t0;
    $display("TEST entries banned by a waiting due read leave the row pick to another bank");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    age_limit   = 1;
    rt_deadline = 1;
    put_read_now(q, 0, 5, 10, 0, ARD_CLASS_BE);
    wait_cycles(60);

    // Let the due miss count, then take its ready flag away and queue the misses behind it
    put_read_now(d, 0, 5, 30, 0, ARD_CLASS_RT);
    wait_cycles(3);
    if (!rq_live_seen[d]) error("due read not due and ready");
    rq_unready[d] = 400;
    for (int n = 0; n < 6; n++) put_read_now(q, 0, 5, 20, 2 * n + 8, ARD_CLASS_BE);
    t0 = cyc;
    while (find_cmd(ARD_CMD_ACT, 0, 5, t0 - 8) < 0 && cyc - t0 < 200) wait_cycles(1);
    k_act = find_cmd(ARD_CMD_ACT, 0, 5, t0 - 8);
    if (k_act < 0 || trace_row[k_act] != 30) error("row of the due read not opened first");
    wait_cycles(20);

    // Insert a read of another bank into the group of the banned misses
    put_read_now(x, 0, 12, 30, 0, ARD_CLASS_BE);
    t0 = cyc;
    if (x / 8 != q / 8) error($sformatf("read %0d is not in the group of miss %0d", x, q));
    wait_cycles(40);

    // Expect the ACT within the pick pipeline, as no other row command is pending
    k_act = find_cmd(ARD_CMD_ACT, 0, 12, t0 - 1);
    if (k_act < 0 || trace_cyc[k_act] - t0 > PICK_BOUND) begin
      error(k_act < 0 ? "no ACT for the read of another bank within 40 cycles" :
            $sformatf("ACT for the read of another bank %0d cycles after its insert, over %0d",
                      trace_cyc[k_act] - t0, PICK_BOUND));
      dump_state();
    end else begin
      $display("  ACT to bank 12 %0d cycles after its read appeared, bound %0d", trace_cyc[k_act] - t0,
               PICK_BOUND);
    end
    if (rq_issued[d]) error("due read issued before the check, so the ban was not tested");
    rq_unready[d] = 0;
    drain();
    finish("ban_others");
  endtask

  // Directed: a write that inherits and can issue is locked for three cycles in every six, as by
  // forward copies, while due misses to another row of its bank keep arriving. The write keeps its
  // row through the locks, and the due read behind it keeps the bench's due bound.
  task automatic test_due_hold_lock();
    int q, w, d, m;
    longint t0, id_w, id_d;
    int k_pre;
    $display("TEST inheriting write keeps its row through short locks against due misses");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    age_limit   = 100000;
    rt_deadline = 1;
    put_read_now(q, 0, 7, 66, 0, ARD_CLASS_BE);
    wait_cycles(60);
    put_write_now(w, 0, 7, 66, 50, 0);
    wq_lock_period[w] = 6;
    id_w = wq_id[w];
    put_read_now(d, 0, 7, 66, 50, ARD_CLASS_RT);
    id_d = rq_id[d];
    t0 = cyc;
    while (!id_issue_cyc.exists(id_d) && cyc - t0 < DUE_BOUND) begin
      if ((cyc - t0) % 20 == 2) put_read_now(m, 0, 7, 67 + ((cyc - t0) / 20) % 4, 2, ARD_CLASS_RT);
      wait_cycles(1);
    end
    if (!id_issue_cyc.exists(id_w) || !id_issue_cyc.exists(id_d)) begin
      error("inheriting write or its due read not issued");
      dump_state();
    end else begin
      k_pre = find_cmd(ARD_CMD_PRE, 0, 7, t0);
      $display("  WR %0d and RD %0d cycles after the read was queued", id_issue_cyc[id_w] - t0,
               id_issue_cyc[id_d] - t0);
      if (k_pre >= 0 && trace_cyc[k_pre] < id_issue_cyc[id_w])
        error($sformatf("row of the inheriting write closed %0d cycles after the read was queued",
                        trace_cyc[k_pre] - t0));
    end
    wq_lock_period[w] = 0;
    drain();
    finish("due_hold_lock");
  endtask

  // Directed: an ECC write-back of a real-time lookup waits beside a stream of due read hits while
  // the write drain is raised. It passes the write bar and issues within the pick, the commands
  // already chosen, the read-to-write turnaround and one precharge-activate.
  task automatic test_rt_wb();
    int q, n, wb, bound;
    longint t0, id_wb;
    $display("TEST real-time ECC write-back beside a stream of due read hits");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    age_limit   = 100000;
    rt_deadline = 1;
    bound = PICK_BOUND + 2 * 4 + tim(ARD_T_RTW) + pa_cost();
    put_read_now(q, 0, 3, 5, 0, ARD_CLASS_BE);
    wait_cycles(60);
    n = 0;
    repeat (100) begin
      while ($countones(rq_valid) < 8) begin
        put_read_now(q, 0, 3, 5, (n % 32) * 2, ARD_CLASS_RT);
        n++;
      end
      wait_cycles(1);
    end
    put_write_now(wb, 0, 9, 100, 0, 0);
    wq_class[wb*2+:2] = ARD_CLASS_RT;
    wq_src[wb*2+:2] = ARD_WSRC_ECCWB;
    wb_drain = 1;
    id_wb = wq_id[wb];
    t0 = cyc;
    while (!id_issue_cyc.exists(id_wb) && cyc - t0 < 2000) begin
      while ($countones(rq_valid) < 8) begin
        put_read_now(q, 0, 3, 5, (n % 32) * 2, ARD_CLASS_RT);
        n++;
      end
      wait_cycles(1);
    end
    wb_drain = 0;
    if (!id_issue_cyc.exists(id_wb)) begin
      error("real-time write-back not issued beside the due reads");
      dump_state();
    end else begin
      $display("  write-back issued %0d cycles after its insert, bound %0d", id_issue_cyc[id_wb] - t0, bound);
      if (id_issue_cyc[id_wb] - t0 > bound) error("real-time write-back over its bound");
    end
    drain();
    $display("  longest due wait %0d", max_due_wait);
    finish("rt_wb");
  endtask

  // Directed: a real-time ECC write-back of rank 1 waits through an all-bank refresh of its rank while
  // writes of rank 0 queue. It bars no other write while the refresh holds or occupies its bank, so the
  // writes of rank 0 issue within the refresh's RFC of their insert.
  task automatic test_rt_wb_ref();
    int w, wb, left;
    longint t0, id_wb;
    longint ids[$];
    $display("TEST real-time ECC write-back through a refresh of its bank, writes of the other rank");
    start(ARD_ORG_BG, 2, ARD_PAGE_OPEN, 0);
    age_limit = 100000;
    ref_limit = 1;
    wait_cycles(4);
    put_write_now(wb, 1, 2, 7, 0, 0);
    wq_class[wb*2+:2] = ARD_CLASS_RT;
    wq_src[wb*2+:2] = ARD_WSRC_ECCWB;
    id_wb = wq_id[wb];
    ref_owed[1] = ref_limit;
    for (int n = 0; n < 12; n++) begin
      put_write_now(w, 0, n % 4, 5, 2 * n, 0);
      ids.push_back(wq_id[w]);
    end
    t0 = cyc;
    wait_cycles(tim(ARD_T_RFCAB));
    left = 0;
    foreach (ids[k]) if (!id_issue_cyc.exists(ids[k])) left++;
    $display("  %0d of %0d writes of rank 0 issued within RFCAB (%0d cycles), REFAB of rank 1 at +%0d",
             ids.size() - left, ids.size(), tim(ARD_T_RFCAB), (find_cmd(ARD_CMD_REFAB, 1, 0, t0 - 20) < 0) ? -1 :
             trace_cyc[find_cmd(ARD_CMD_REFAB, 1, 0, t0 - 20)] - t0);
    if (find_cmd(ARD_CMD_REFAB, 1, 0, t0 - 20) < 0) error("no REFAB of rank 1 while the write-back waited");
    if (left > 0) error($sformatf("%0d writes of rank 0 held behind a write-back that cannot issue", left));
    wait_id(id_wb, 400);
    drain();
    finish("rt_wb_ref");
  endtask

  // Directed: a write hit inherits a due read's priority but waits for an older read of its line,
  // which waits for its check bytes from a due fill in another row of the same bank. Two more due
  // misses wait on that bank, and two write-backs to the fill's row wait behind the due reads. None
  // of them may keep the bank from the due misses, and every entry must issue.
  task automatic test_due_blocked_hold();
    int q, o, w, l, f, m;
    longint ids[$];
    longint t0;
    int left;
    $display("TEST write that inherits but waits for a read that waits for a due fill of its bank");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    age_limit   = 100000;
    rt_deadline = 1;

    // Open row 66 of bank 7
    put_read_now(q, 0, 7, 66, 0, ARD_CLASS_BE);
    wait_cycles(60);

    // Queue the read that will wait for its check bytes, the write of its line and the due read of
    // that line, and let the write inherit while row 66 is open
    put_read_now(o, 0, 7, 66, 50, ARD_CLASS_BE);
    rq_unready[o] = 1000000;
    rq_due_ready[o] = 1;
    ids.push_back(rq_id[o]);
    put_write_now(w, 0, 7, 66, 50, 0);
    ids.push_back(wq_id[w]);
    if (wq_wait_rd[w] != o) error("write does not wait for the older read of its line");
    put_read_now(l, 0, 7, 66, 50, ARD_CLASS_RT);
    ids.push_back(rq_id[l]);
    if (rq_wait_wr[l] != w) error("due read does not wait for the write of its line");
    wait_cycles(10);

    // Make the older read wait for a due fill in another row of the bank
    put_read_now(f, 0, 7, 57352, 8, ARD_CLASS_RT);
    ids.push_back(rq_id[f]);
    rq_wait_fill[o] = f;
    rq_unready[o] = 0;

    // Add the two due misses and the two write-backs
    put_read_now(m, 0, 7, 65, 2, ARD_CLASS_RT);
    ids.push_back(rq_id[m]);
    put_read_now(m, 0, 7, 67, 4, ARD_CLASS_RT);
    ids.push_back(rq_id[m]);
    put_write_now(m, 0, 7, 57352, 16, 0);
    ids.push_back(wq_id[m]);
    put_write_now(m, 0, 7, 57352, 24, 0);
    ids.push_back(wq_id[m]);
    t0 = cyc;

    // Wait for every entry, well past the bench's due bound
    left = ids.size();
    while (left > 0 && cyc - t0 < 4 * DUE_BOUND) begin
      wait_cycles(1);
      left = 0;
      foreach (ids[k]) if (!id_issue_cyc.exists(ids[k])) left++;
    end
    if (left > 0) begin
      error($sformatf("%0d of %0d entries not issued %0d cycles after the last insert", left,
                      ids.size(), cyc - t0));
      dump_state();
    end else begin
      $display("  all %0d entries issued within %0d cycles, longest due wait %0d", ids.size(),
               cyc - t0, max_due_wait);
      drain();
    end
    finish("due_blocked_hold");
  endtask

  // Directed: a refresh reaches its limit in the issue cycle of an ACT chosen for one of its banks
  task automatic test_ref_act_race(input bit per_bank);
    int q, k_act, k_ref;
    int bank;
    $display("TEST refresh urgent in the issue cycle of a chosen ACT, %s", per_bank ? "per-bank" :
             "all-bank");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, per_bank);
    ref_limit = 1;
    ref_next_bank[0] = 3;
    wait_cycles(4);
    bank = per_bank ? 11 : 6;
    race_ref_rank = 0;
    put_read_now(q, 0, bank, 40, 0, ARD_CLASS_BE);
    wait_cycles(200);
    if (race_cyc < 0) error("no ACT was chosen for a bank of the refresh");
    else begin
      k_act = find_cmd(ARD_CMD_ACT, 0, bank, race_cyc);
      k_ref = find_cmd(per_bank ? ARD_CMD_REFPB : ARD_CMD_REFAB, 0, per_bank ? 3 : 0, race_cyc);
      if (k_ref < 0) error("refresh not issued");
      else if (k_act >= 0 && trace_cyc[k_act] < trace_cyc[k_ref])
        error($sformatf("ACT in cycle %0d went ahead of the urgent refresh in cycle %0d",
                        trace_cyc[k_act] - race_cyc, trace_cyc[k_ref] - race_cyc));
      else
        $display("  refresh %0d cycles after it became urgent, then the read's ACT",
                 trace_cyc[k_ref] - race_cyc);
      if (!rq_issued[q]) error("read not issued after the refresh");
    end
    drain();
    finish(per_bank ? "ref_act_race_pb" : "ref_act_race_ab");
  endtask

  // Directed: a refresh becomes urgent just after a due read's ACT. The read still reads its row,
  // which the refresh could not close before tRAS anyway, and the refresh is not held past that.
  task automatic test_due_hit_ref();
    int d, k_act, k_ref;
    longint t_urgent;
    $display("TEST refresh urgent just after the ACT of a due read");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    ref_limit = 1;
    rt_deadline = 0;
    wait_cycles(4);
    put_read_now(d, 0, 6, 30, 0, ARD_CLASS_RT);
    k_act = -1;
    for (int n = 0; n < 50 && k_act < 0; n++) begin
      wait_cycles(1);
      k_act = find_cmd(ARD_CMD_ACT, 0, 6, 0);
    end
    wait_cycles(2);
    ref_owed[0] = ref_limit;
    t_urgent = cyc;
    wait_cycles(300);
    k_ref = find_cmd(ARD_CMD_REFAB, 0, 0, t_urgent);
    if (k_act < 0 || k_ref < 0) error("ACT or REFAB missing");
    else if (!rq_issued[d]) error("due read not issued");
    else begin
      $display("  RD %0d and REFAB %0d cycles after the ACT (tRAS %0d)", rq_issue_cyc[d] - trace_cyc[k_act],
               trace_cyc[k_ref] - trace_cyc[k_act], TIM575[ARD_T_RAS]);
      if (rq_issue_cyc[d] > trace_cyc[k_ref]) error("due read held behind the refresh that closed its row");
      if (trace_cyc[k_ref] - trace_cyc[k_act] > TIM575[ARD_T_RAS] + TIM575[ARD_T_RPAB] + 12)
        error("refresh held past the row's tRAS");
    end
    drain();
    finish("due_hit_ref");
  endtask

  // Directed: a per-bank refresh becomes urgent just after an ACT, and due hits to that row keep
  // arriving every four cycles. They may read the row only within its tRC, so the refresh is not
  // pushed out by the run.
  task automatic test_due_hit_run();
    int d, k_act, k_ref;
    int limit;
    $display("TEST run of due hits to the bank of an urgent per-bank refresh");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 1);
    ref_limit = 1;
    rt_deadline = 0;
    ref_next_bank[0] = 2;
    wait_cycles(4);
    put_read_now(d, 0, 2, 30, 0, ARD_CLASS_RT);
    k_act = -1;
    for (int n = 0; n < 50 && k_act < 0; n++) begin
      wait_cycles(1);
      k_act = find_cmd(ARD_CMD_ACT, 0, 2, 0);
    end
    ref_owed[0] = ref_limit;
    for (int n = 1; n <= 16; n++) begin
      put_read_now(d, 0, 2, 30, 2 * n, ARD_CLASS_RT);
      wait_cycles(4);
    end
    wait_cycles(300);
    k_ref = find_cmd(ARD_CMD_REFPB, 0, 2, 0);
    limit = TIM575[ARD_T_RC] + 4 + TIM575[ARD_T_RTP] + TIM575[ARD_T_RPPB] + 8;
    if (k_act < 0 || k_ref < 0) error("ACT or REFPB missing");
    else begin
      $display("  REFPB %0d cycles after the ACT, limit %0d", trace_cyc[k_ref] - trace_cyc[k_act], limit);
      if (trace_cyc[k_ref] - trace_cyc[k_act] > limit) error("run of due hits held the urgent refresh");
    end
    drain();
    finish("due_hit_run");
  endtask

  // Directed: a read falls due in the cycle in which a PRE (a hit read) or an ACT (a miss to a
  // closed bank) is chosen for another entry of its bank. The due read may be a real-time read or
  // any other entry marked due, such as an ECC fill.
  task automatic test_due_race(input bit pre, input int cls);
    int q, d, y;
    int bank;
    longint id_d;
    string name;
    name = pre ? "due_pre_race" : "due_act_race";
    if (cls != ARD_CLASS_RT) name = {name, "_fill"};
    $display("TEST read falls due as %s for another entry of its bank is chosen%s",
             pre ? "a PRE" : "an ACT", cls == ARD_CLASS_RT ? "" : ", due flag of a fill");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    rt_deadline = 100000;
    age_limit = 1;
    bank = pre ? 5 : 6;
    if (pre) begin
      put_read_now(q, 0, bank, 10, 0, ARD_CLASS_BE);
      wait_cycles(60);
    end
    put_read_now(d, 0, bank, 10, 4, cls);
    rq_unready[d] = 120;
    id_d = rq_id[d];
    race_due_bank = bank;
    race_due_pre = pre;
    race_due_entry = d;
    put_read_now(y, 0, bank, 20, 8, ARD_CLASS_BE);
    wait_cycles(300);
    if (race_cyc < 0) error("no command for the other entry was chosen");
    else if (!id_issue_cyc.exists(id_d)) error("due read not issued");
    else begin
      for (int k = 0; k < trace_code.size(); k++) begin
        if (trace_cyc[k] > race_cyc && trace_cyc[k] < id_issue_cyc[id_d] && trace_bank[k] == bank &&
            (trace_code[k] == ARD_CMD_PRE || (trace_code[k] == ARD_CMD_ACT && trace_row[k] != 10)))
          error($sformatf("%s in cycle %0d after the read fell due, before its RD",
                          trace_code[k] == ARD_CMD_PRE ? "PRE" : "ACT", trace_cyc[k] - race_cyc));
      end
      $display("  due read issued %0d cycles after it fell due", id_issue_cyc[id_d] - race_cyc);
    end
    drain();
    finish(name);
  endtask

  // Directed: a hit that is not ready does not hold its row against a ready miss, while a ready hit
  // does until the miss ages
  task automatic test_unready_hit();
    int q, h, y;
    int k_pre;
    longint t0;
    $display("TEST hits that are not ready and a ready miss to another row");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    age_limit = 200;
    put_read_now(q, 0, 7, 10, 0, ARD_CLASS_BE);
    wait_cycles(60);
    put_read_now(h, 0, 7, 10, 2, ARD_CLASS_BE);
    rq_unready[h] = 150;
    put_read_now(y, 0, 7, 20, 4, ARD_CLASS_BE);
    t0 = cyc;
    wait_cycles(100);
    k_pre = find_cmd(ARD_CMD_PRE, 0, 7, t0);
    if (k_pre < 0 || !rq_issued[y]) error("ready miss held behind a hit that is not ready");
    else $display("  PRE %0d cycles after the miss arrived", trace_cyc[k_pre] - t0);
    drain();

    put_read_now(q, 0, 9, 10, 0, ARD_CLASS_BE);
    wait_cycles(60);
    put_write_now(h, 0, 9, 10, 2, 0);
    wq_lock_left[h] = 120;
    put_read_now(y, 0, 9, 20, 4, ARD_CLASS_BE);
    put_read_now(q, 0, 9, 10, 6, ARD_CLASS_BE);
    rq_unready[q] = 150;
    t0 = cyc;
    wait_cycles(100);
    if (find_cmd(ARD_CMD_PRE, 0, 9, t0) < 0) error("ready miss held behind a locked write");
    drain();

    put_read_now(q, 0, 11, 10, 0, ARD_CLASS_BE);
    wait_cycles(60);
    put_read_now(h, 0, 11, 10, 2, ARD_CLASS_BE);
    put_read_now(y, 0, 11, 20, 4, ARD_CLASS_BE);
    t0 = cyc;
    wait_cycles(40);
    k_pre = find_cmd(ARD_CMD_PRE, 0, 11, t0);
    if (!rq_issued[h]) error("ready hit not issued");
    else if (k_pre >= 0 && trace_cyc[k_pre] < rq_issue_cyc[h]) error("ready hit lost its row to a miss");
    drain();
    finish("unready_hit");
  endtask

  // Directed: open, closed and idle-timer page policies
  task automatic test_page_policies();
    int q, k, p;
    $display("TEST page policies");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    put_read_now(q, 0, 4, 11, 0, ARD_CLASS_BE);
    wait_cycles(300);
    if (!rq_issued[q]) error("open policy: read not issued");
    if (find_cmd(ARD_CMD_PRE, 0, 4, 0) >= 0) error("open policy closed a row without a miss");
    if (!bnk_open[4]) error("open policy: bank not left open");
    put_read_now(q, 0, 4, 12, 0, ARD_CLASS_BE);
    wait_cycles(100);
    if (find_cmd(ARD_CMD_PRE, 0, 4, 0) < 0) error("open policy: miss did not close the row");
    drain();
    finish("page_open");

    start(ARD_ORG_BG, 1, ARD_PAGE_CLOSED, 0);
    put_read_now(q, 0, 5, 11, 0, ARD_CLASS_BE);
    put_read_now(q, 0, 5, 11, 2, ARD_CLASS_BE);
    wait_cycles(200);
    k = 0;
    for (int n = 0; n < trace_code.size(); n++) begin
      if (trace_code[n] == ARD_CMD_RD) begin
        k++;
        if (k == 1 && trace_ap[n]) error("closed policy: ap on a read with another hit queued");
        if (k == 2 && !trace_ap[n]) error("closed policy: no ap on the last hit");
      end
    end
    if (k != 2) error("closed policy: reads not issued");
    if (bnk_open[5]) error("closed policy: bank left open");
    drain();
    finish("page_closed");

    start(ARD_ORG_BG, 1, ARD_PAGE_TIMER, 0);
    csr_page_timer = 16'd50;
    put_read_now(q, 0, 7, 11, 0, ARD_CLASS_BE);
    wait_cycles(300);
    k = find_cmd(ARD_CMD_RD, 0, 7, 0);
    p = find_cmd(ARD_CMD_PRE, 0, 7, 0);
    if (k < 0 || p < 0) error("timer policy: no read or no precharge");
    else begin
      $display("  precharge %0d cycles after the read", trace_cyc[p] - trace_cyc[k]);
      if (trace_cyc[p] - trace_cyc[k] < 50 || trace_cyc[p] - trace_cyc[k] > 60)
        error("timer policy: precharge not near the programmed idle time");
    end
    drain();
    finish("page_timer");
  endtask

  // Refresh in both modes with background traffic
  task automatic test_refresh(input bit per_bank, input int nranks);
    $display("TEST refresh, %s, %0d rank(s)", per_bank ? "per-bank" : "all-bank", nranks);
    start(ARD_ORG_BG, nranks, ARD_PAGE_OPEN, per_bank);
    ref_enable = 1;
    ref_limit = 4;
    gen_rows = 8;
    gen_mode = 3;
    rt_percent = 5;
    raw_percent = 5;
    wait_cycles(per_bank ? 6000 : 12000);
    drain();
    $display("  %0d REFAB, %0d REFPB, most owed %0d", u_chk.n_refab, u_chk.n_refpb, max_owed);
    if (u_chk.n_refab + u_chk.n_refpb == 0) error("no refresh issued");
    finish(per_bank ? "refresh_per_bank" : "refresh_all_bank");
  endtask

  // Random mixed traffic with locks, dependencies and due reads
  task automatic test_random(input int org, input int nranks, input int policy, input bit bl32);
    $display("TEST random mix, organization %0d, %0d rank(s), page policy %0d, BL%0d", org, nranks,
             policy, bl32 ? 32 : 16);
    start(org, nranks, policy, 0);
    csr_bl32 = bl32;
    ref_enable = 1;
    gen_rows = 6;
    lock_rate = 20;
    rt_percent = 10;
    raw_percent = 10;
    gen_mode = 3;
    wait_cycles(4000);
    // Hand the slots to the sequencer for a while, then quiesce: the queues must drain
    seq_own_set = 1;
    wait_cycles(150);
    seq_own_set = 0;
    seq_running_set = 0;
    drain();
    seq_running_set = 1;
    gen_mode = 3;
    wait_cycles(4000);
    drain();
    $display("  %0d commands, %0d entries, %0d dropped picks, longest due wait %0d",
             trace_code.size(), issued, drops, max_due_wait);
    finish("random");
  endtask

  // Turn of one direction before an aged entry of the other takes over, in cycles
  localparam int TURN = 64;

  // Cost of one turn of the other direction: the turn, the column commands already chosen and
  // both turnarounds (AT of the interface specification, section "Aging and outstanding reads")
  function automatic int turn_cost();
    int spacing;
    spacing = (tim(ARD_T_CCDL) > 4) ? tim(ARD_T_CCDL) : 4;
    return TURN + 2 * spacing + tim(ARD_T_WDLAT) + 4 + tim(ARD_T_WTRL) + tim(ARD_T_RTW);
  endfunction

  // One precharge-activate of the design document's bound
  function automatic int pa_cost();
    return tim(ARD_T_WDLAT) + 4 + tim(ARD_T_WR) + tim(ARD_T_RPPB) + tim(ARD_T_FAW) + tim(ARD_T_RCD);
  endfunction

  // Top up the write queue to a level with writes to the rows 5 of eight banks from a first bank
  task automatic keep_writes(input int level, input int first, inout int n);
    int w;
    while ($countones(wq_valid) < level && free_wq() >= 0) begin
      w = free_wq();
      put_write(w, 0, first + n % 8, 5, ((n / 8) % 32) * 2, ARD_CLASS_BE, 0);
      n++;
    end
  endtask

  // Top up the read queue the same way
  task automatic keep_reads(input int level, inout int n);
    int q;
    while ($countones(rq_valid) < level && free_rq() >= 0) begin
      q = free_rq();
      put_read(q, 0, n % 8, 5, ((n / 8) % 32) * 2 + 1, ARD_CLASS_BE, 0);
      n++;
    end
  endtask

  // Directed: an aged read ends a write stream that stays above the high watermark, and an aged
  // write ends a read stream below the high watermark, each within its turn rule
  task automatic test_aged_turns();
    int q, w, n, bound;
    longint t0, id_x;
    bound = 256 + turn_cost() + pa_cost() + 8;

    $display("TEST aged read under a write stream above the high watermark");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    n = 0;
    keep_writes(26, 0, n);
    wait_cycles(100);
    put_read_now(q, 0, 9, 3, 0, ARD_CLASS_BE);
    id_x = rq_id[q];
    t0 = cyc;
    while (!id_issue_cyc.exists(id_x) && cyc - t0 < 4000) begin
      keep_writes(26, 0, n);
      wait_cycles(1);
    end
    if (!id_issue_cyc.exists(id_x)) error("aged read not issued under the write stream");
    else if (id_issue_cyc[id_x] - t0 > bound)
      error($sformatf("aged read waited %0d cycles, bound %0d", id_issue_cyc[id_x] - t0, bound));
    else $display("  aged read issued %0d cycles after its insert, bound %0d", id_issue_cyc[id_x] - t0, bound);
    drain();
    finish("aged_read");

    $display("TEST aged write under a read stream below the high watermark");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    n = 0;
    keep_reads(40, n);
    wait_cycles(100);
    put_write_now(w, 0, 9, 3, 0, 0);
    id_x = wq_id[w];
    t0 = cyc;
    while (!id_issue_cyc.exists(id_x) && cyc - t0 < 4000) begin
      keep_reads(40, n);
      wait_cycles(1);
    end
    if (!id_issue_cyc.exists(id_x)) error("aged write not issued under the read stream");
    else if (id_issue_cyc[id_x] - t0 > bound)
      error($sformatf("aged write waited %0d cycles, bound %0d", id_issue_cyc[id_x] - t0, bound));
    else $display("  aged write issued %0d cycles after its insert, bound %0d", id_issue_cyc[id_x] - t0, bound);
    drain();
    finish("aged_write");
  endtask

  // Per older entry of an aged read: a turn or the entry's row cycle, then the commands already
  // chosen, both turnarounds and the pick (E of the interface specification, one rank)
  function automatic int entry_cost();
    return ((tim(ARD_T_RC) > TURN) ? tim(ARD_T_RC) : TURN) + turn_cost() - TURN + 4;
  endfunction

  // Directed: a chain of aged reads that each need a row cycle of one bank, under a write stream
  // to other banks at the 200 MHz set, where a row cycle is far shorter than a turn. Read k of the
  // chain has k older entries, so it must issue within AGE + (k + 1) x E + B0 of its insert.
  task automatic test_aged_chain();
    int q, n, worst, bound;
    longint ids[32];
    longint t_ins[32];
    longint waited;
    $display("TEST chain of row-missing aged reads to one bank under a write stream, 200 MHz set");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    set200 = $test$plusargs("chain575") ? 0 : 1;
    set_timing();
    n = 0;
    keep_writes(26, 1, n);
    wait_cycles(100);
    for (int k = 0; k < 32; k++) begin
      put_read_now(q, 0, 0, 100 + k, 0, ARD_CLASS_BE);
      ids[k] = rq_id[q];
      t_ins[k] = cyc;
    end
    n = 0;
    while (!id_issue_cyc.exists(ids[31]) && n < 20000) begin
      keep_writes(26, 1, n);
      wait_cycles(1);
      n++;
    end
    worst = 0;
    for (int k = 0; k < 32; k++) begin
      bound = age_limit + (k + 1) * entry_cost() + B0_200;
      if (!id_issue_cyc.exists(ids[k])) begin
        error($sformatf("chain read %0d not issued", k));
        if (verbose && k == 0) dump_state();
      end else begin
        waited = id_issue_cyc[ids[k]] - t_ins[k];
        if (waited > worst) worst = waited;
        if (waited > bound) error($sformatf("chain read %0d waited %0d cycles, bound %0d", k, waited, bound));
      end
    end
    $display("  last chain read issued %0d cycles after its insert, bound %0d, per entry %0d", worst,
             age_limit + 32 * entry_cost() + B0_200, entry_cost());
    drain();
    finish("aged_chain");
  endtask

  // Age limit, queue level and banks of the flood
  localparam int FLOOD_AGE = 16;
  localparam int FLOOD_LEVEL = 12;
  int flood_banks;

  // Top up the read queue with hits to row 10 of banks 0 to flood_banks - 1 in turn. Bank 0 then holds
  // aged ready hits at all times, and gets every RD with one bank or every third with three.
  task automatic keep_flood(inout int n);
    int q;
    while ($countones(rq_valid) < FLOOD_LEVEL && free_rq() >= 0) begin
      q = free_rq();
      put_read(q, 0, n % flood_banks, 10, ((n / flood_banks) % 32) * 2, ARD_CLASS_BE, 0);
      n++;
    end
  endtask

  function automatic string since(input longint at, input longint from);
    return (at < 0) ? "none" : $sformatf("+%0d", at - from);
  endfunction

  // Count the refreshes of rank 0 between two cycles
  function automatic int ref_count(input longint from, input longint to);
    int count;
    count = 0;
    for (int k = 0; k < trace_code.size(); k++)
      if (trace_rank[k] == 0 && trace_cyc[k] > from && (to < 0 || trace_cyc[k] <= to) &&
          (trace_code[k] == ARD_CMD_REFAB || trace_code[k] == ARD_CMD_REFPB))
        count++;
    return count;
  endfunction

  // Cost of those refreshes, leaving out the one that B0 holds unless asked for every one
  function automatic longint ref_cost(input longint from, input longint to, input bit all);
    int count;
    count = ref_count(from, to);
    if (!all && count > 0) count--;
    return longint'(count) * tim(ARD_T_RFCAB);
  endfunction

  // Directed: one read of row 20 of bank 0 while reads of row 10 keep arriving there, some of them
  // always aged. Hits that did not open the row may not keep it from the aged miss.
  task automatic test_aged_flood(input bit slow, input bit refresh, input int banks);
    int m, n, n_ahead, k_close, k_act, slot;
    longint t_ins, t_aged, id_m, t_close, t_act, t_rd, close_limit, limit;
    string name;
    name = $sformatf("aged_flood_%s%0d%s", (banks > 1) ? $sformatf("%0db_", banks) : "", slow ? 200 : 575,
                     refresh ? "_ref" : "");
    $display("TEST aged miss under a flood of hits to its bank, %0d bank(s), %0d MHz set, %s", banks,
             slow ? 200 : 575, refresh ? "all-bank refresh at its limit" : "no refresh");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    set200 = slow;
    set_timing();
    age_limit = FLOOD_AGE;
    age_step = 4;
    flood_banks = banks;
    slot = (tim(ARD_T_CCDL) > 4) ? tim(ARD_T_CCDL) : 4;

    // Let the first refresh fall due just before the miss ages
    ref_enable = refresh;
    ref_limit = 1;
    ref_timer[0] = TIM575[ARD_T_REFI] - 300 - FLOOD_AGE / 2;
    n = 0;
    while (cyc < 300) begin
      keep_flood(n);
      wait_cycles(1);
    end
    put_read_now(m, 0, 0, 20, 0, ARD_CLASS_BE);
    id_m = rq_id[m];
    t_ins = cyc;
    t_aged = t_ins + FLOOD_AGE;
    while (cyc < t_aged) begin
      keep_flood(n);
      wait_cycles(1);
    end

    // Count the entries of bank 0 that the pick can put ahead of the miss: older ones, and those in
    // its step of the age field, which go ahead by index
    n_ahead = 0;
    for (int e = 0; e < n_rq; e++)
      if (e != m && rq_valid[e] && !rq_issued[e] && rq_bank[e*4+:4] == 0 &&
          rq_age_full[e] > rq_age_full[m] - age_step)
        n_ahead++;

    // Each entry of bank 0 ahead of the miss, and the miss itself, takes at most one E of the bank,
    // every other queued entry one column slot, and each refresh past the one in B0 its RFC.
    close_limit = t_aged + entry_cost();
    limit = t_aged + (n_ahead + 1) * entry_cost() + FLOOD_LEVEL * slot + (slow ? B0_200 : B0_575);
    while (!id_issue_cyc.exists(id_m) && cyc < limit + ref_cost(t_ins, cyc, 0) + 4 * entry_cost()) begin
      keep_flood(n);
      wait_cycles(1);
    end

    // Find the close of row 10, the ACT of row 20 and the RD of the miss
    k_close = -1;
    k_act = -1;
    for (int k = trace_code.size() - 1; k >= 0; k--) begin
      if (trace_cyc[k] > t_ins && trace_rank[k] == 0 &&
          ((trace_code[k] == ARD_CMD_PRE && trace_bank[k] == 0) || trace_code[k] == ARD_CMD_PREA))
        k_close = k;
      if (trace_cyc[k] > t_ins && trace_code[k] == ARD_CMD_ACT && trace_rank[k] == 0 &&
          trace_bank[k] == 0 && trace_row[k] == 20)
        k_act = k;
    end
    t_close = (k_close < 0) ? -1 : trace_cyc[k_close];
    t_act = (k_act < 0) ? -1 : trace_cyc[k_act];
    t_rd = id_issue_cyc.exists(id_m) ? id_issue_cyc[id_m] : -1;
    $display("  %0d entries of bank 0 ahead, %0d refreshes, from the insert: close %s (bound %0d), ACT %s, RD %s (bound %0d)",
             n_ahead, ref_count(t_ins, cyc), since(t_close, t_ins),
             close_limit + ref_cost(t_ins, t_close, 1) - t_ins, since(t_act, t_ins), since(t_rd, t_ins),
             limit + ref_cost(t_ins, t_rd, 0) - t_ins);

    // Check each command against its bound
    if (t_close < 0) error("row 10 of bank 0 not closed for the aged miss");
    else if (t_close > close_limit + ref_cost(t_ins, t_close, 1)) error("row 10 closed past its bound");
    if (t_act < 0) error("no ACT of row 20 for the aged miss");
    else if (t_act > limit + ref_cost(t_ins, t_act, 0)) error("ACT of the aged miss past its bound");
    if (t_rd < 0) error($sformatf("aged miss not issued %0d cycles after its insert", cyc - t_ins));
    else if (t_rd > limit + ref_cost(t_ins, t_rd, 0)) error("RD of the aged miss past its bound");
    if (t_rd < 0 && verbose) dump_state();
    ref_enable = 0;
    drain();
    finish(name);
  endtask

  // Random: with a short age limit both directions hold aged entries most of the time. Each must
  // keep issuing, and due reads keep their bound.
  task automatic test_aged_both();
    longint rd0, wr0;
    $display("TEST aged reads and writes at once, random 2:1 mix with real-time reads");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    ref_enable = 1;
    age_limit = 48;
    gen_rows = 64;
    rt_percent = 5;
    gen_mode = 2;
    wait_cycles(1000);
    for (int k = 0; k < 8; k++) begin
      rd0 = u_chk.n_rd;
      wr0 = u_chk.n_wr;
      wait_cycles(600);
      if (u_chk.n_rd == rd0 || u_chk.n_wr == wr0)
        error($sformatf("window %0d: %0d reads and %0d writes issued", k, u_chk.n_rd - rd0,
                        u_chk.n_wr - wr0));
    end
    drain();
    $display("  %0d commands, longest due wait %0d", trace_code.size(), max_due_wait);
    finish("aged_both");
  endtask

  // A write locked while it is the column candidate is dropped and issued later
  task automatic test_late_lock();
    $display("TEST write locked in the check cycle");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    gen_rows  = 4;
    gen_mode  = 2;
    late_lock = 1;
    wait_cycles(4000);
    late_lock = 0;
    drain();
    $display("  %0d late locks, %0d dropped picks", late_locks, drops);
    if (late_locks == 0 || drops == 0) error("no late lock reached the check");
    finish("late_lock");
  endtask

  // Reset in the middle of traffic, then run again from a clean start
  task automatic test_reset_mid();
    $display("TEST reset in mid-traffic");
    start(ARD_ORG_BG, 2, ARD_PAGE_OPEN, 0);
    ref_enable = 1;
    gen_rows = 6;
    gen_mode = 3;
    rt_percent = 10;
    raw_percent = 10;
    wait_cycles(1500 + rnd(100));
    $display("  reset with %0d reads and %0d writes queued", $countones(rq_valid), $countones(
                                                                                       wq_valid));
    start(ARD_ORG_BG, 2, ARD_PAGE_OPEN, 0);
    ref_enable = 1;
    gen_rows   = 6;
    gen_mode   = 3;
    wait_cycles(2000);
    drain();
    finish("reset_mid");
  endtask

  // Random traffic under a timing set in which tFAW binds before tRRD
  task automatic test_faw();
    $display("TEST random mix with a binding four-activate window");
    start(ARD_ORG_BG, 1, ARD_PAGE_CLOSED, 0);
    csr_tim_act[ARD_T_FAW*16+:16] = 16'd20;
    csr_tim_act[ARD_T_RRDL*16+:16] = 16'd2;
    csr_tim_act[ARD_T_RRDS*16+:16] = 16'd1;
    gen_rows = 64;
    gen_mode = 2;
    wait_cycles(6000);
    drain();
    $display("  %0d activates in %0d commands", u_chk.n_act, trace_code.size());
    finish("faw");
  endtask

  // Utilization of sequential and random streams
  task automatic test_utilization();
    $display("TEST data-bus utilization, one rank, BG, BL32, per-bank refresh");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 1);
    ref_enable = 1;
    measure("sequential 64 B reads", 1, 6000, 85);
    finish("util_sequential");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 1);
    ref_enable = 1;
    gen_rows   = 16384;
    measure("random 64 B reads and writes 2:1", 2, 6000, 60);
    finish("util_random");

    // Give four read streams rows of their own in the same banks, so that every read needs a PRE and
    // an ACT of its own
    $display("TEST data-bus utilization, four read streams sharing the banks, all-bank refresh");
    start(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 0);
    ref_enable = 1;
    measure("four streams of 64 B reads", 4, 6000, 85);
    finish("util_streams");

    // Split the streams across two ranks, so that both row sub-controllers offer in the same cycles
    $display("TEST data-bus utilization, four read streams on two ranks, all-bank refresh");
    start(ARD_ORG_BG, 2, ARD_PAGE_OPEN, 0);
    ref_enable = 1;
    measure("four streams of 64 B reads on two ranks", 4, 6000, 85);
    finish("util_streams_2r");
  endtask

  string only;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h1234_5678 ^ (seed * 32'h9e37_79b9);
    if (rng_state == 0) rng_state = 1;
    $display("tb_schbnk: seed %0d", seed);
    if (!$value$plusargs("test=%s", only)) only = "all";
    verbose = $test$plusargs("verbose");
    if (only == "all" || only == "direction") test_direction();
    if (only == "all" || only == "latency") test_latency();
    if (only == "all" || only == "first_group") test_first_group();
    if (only == "all" || only == "rank_group") test_rank_group();
    if (only == "all" || only == "two_due") test_two_due();
    if (only == "all" || only == "due_ban") test_due_ban();
    if (only == "all" || only == "ban_others") test_ban_others();
    if (only == "all" || only == "due_blocked_hold") test_due_blocked_hold();
    if (only == "all" || only == "due_hold_lock") test_due_hold_lock();
    if (only == "all" || only == "rt_wb") begin
      test_rt_wb();
      test_rt_wb_ref();
    end
    if (only == "all" || only == "due_col_hold") test_due_col_hold();
    if (only == "all" || only == "due_hold_rank") test_due_hold_rank();
    if (only == "all" || only == "due_ccd") test_due_ccd();
    if (only == "all" || only == "prea_rfc") test_prea_rfc();
    if (only == "all" || only == "ap_limit") test_ap_limit();
    if (only == "all" || only == "wr_recovery") begin
      test_wr_recovery(1);
      test_wr_recovery(0);
    end
    if (only == "all" || only == "dist_limit") test_dist_limit();
    if (only == "all" || only == "unready_hit") test_unready_hit();
    if (only == "all" || only == "race") begin
      test_ref_act_race(0);
      test_ref_act_race(1);
      test_due_race(1, ARD_CLASS_RT);
      test_due_race(0, ARD_CLASS_RT);
      test_due_race(1, ARD_CLASS_BE);
      test_due_hit_ref();
      test_due_hit_run();
    end
    if (only == "all" || only == "page") test_page_policies();
    if (only == "all" || only == "refresh") begin
      test_refresh(0, 2);
      test_refresh(1, 1);
    end
    if (only == "all" || only == "random") begin
      test_random(ARD_ORG_BG, 1, ARD_PAGE_OPEN, 1);
      test_random(ARD_ORG_16B, 2, ARD_PAGE_CLOSED, 1);
      test_random(ARD_ORG_8B, 1, ARD_PAGE_TIMER, 1);
      test_random(ARD_ORG_BG, 2, ARD_PAGE_OPEN, 0);
      test_faw();
      test_reset_mid();
      test_late_lock();
    end
    if (only == "all" || only == "aged") begin
      test_aged_turns();
      test_aged_chain();
      test_aged_both();
    end
    if (only == "all" || only == "aged" || only == "aged_flood") begin
      for (int banks = 1; banks <= 3; banks += 2) begin
        test_aged_flood(0, 0, banks);
        test_aged_flood(0, 1, banks);
        test_aged_flood(1, 0, banks);
        test_aged_flood(1, 1, banks);
      end
    end
    if (only == "all" || only == "util") test_utilization();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_schbnk failed");
    $finish;
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 300000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_schbnk: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_schbnk: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_schbnk: %0d cycles", wd_cycles);

endmodule
