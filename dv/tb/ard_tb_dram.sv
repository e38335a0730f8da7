// Behavioral device model behind the command slots

module ard_tb_dram (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  1:0] phy_cmd_valid,
    input  logic [  7:0] phy_cmd_code,
    input  logic [  1:0] phy_cmd_rank,
    input  logic [  3:0] phy_cmd_bg,
    input  logic [  7:0] phy_cmd_ba,
    input  logic [ 35:0] phy_cmd_row,
    input  logic [ 11:0] phy_cmd_col,
    input  logic [  1:0] phy_cmd_ap,
    input  logic [  1:0] phy_cmd_bl32,
    input  logic [ 15:0] phy_cmd_ma,
    input  logic [ 15:0] phy_cmd_op,
    input  logic         phy_wr_valid,
    input  logic [127:0] phy_wr_data,
    input  logic [ 15:0] phy_wr_mask,
    output logic         phy_rd_valid,
    output logic [127:0] phy_rd_data,
    input  logic         phy_init_start,
    output logic         phy_init_done,
    input  logic         phy_freq_req,
    input  logic [  1:0] phy_freq_set,
    output logic         phy_freq_ack
);

  timeunit 1ps; timeprecision 1ps;

  `include "ard_defs.vh"

  localparam int NR = 2;
  localparam int NB = 16;
  localparam int NG = 4;
  localparam longint NEVER = -64'sd1000000;

  // Read data reaches the interface this many cycles after the device bus, so the bus check uses RDLAT minus it
  localparam int PHY_RD_DELAY = 3;

  // Configuration, set by the testbench
  int tim[ARD_NSET][ARD_TIM_N];
  int active_set;
  int org;
  bit two_ranks;
  bit ref_per_bank;
  bit ref_check_en;
  int init_delay;
  int freq_delay;
  bit verbose;

  // Bank state
  bit open[NR][NB];
  int open_row[NR][NB];
  bit ap_pending[NR][NB];
  longint t_act[NR][NB];
  longint t_rd[NR][NB];
  int b_rd[NR][NB];
  longint t_wr[NR][NB];
  int b_wr[NR][NB];
  longint t_mwr[NR][NB];

  // Every rule is measured from the issue cycle of the earlier command with the set that is active at the
  // later one, so a bank keeps the commands that closed or refreshed it rather than a ready cycle
  longint t_pre[NR][NB];
  longint t_prea[NR][NB];
  bit ap_closed[NR][NB];
  longint t_ap[NR][NB];
  bit ap_write[NR][NB];
  int ap_beats[NR][NB];
  longint t_refpb_bank[NR][NB];

  // Rank state
  longint last_act_g[NR][NG];
  longint faw_q[NR][$];
  longint last_rd_g[NR][NG];
  int last_rd_g_b[NR][NG];
  longint last_wr_g[NR][NG];
  int last_wr_g_b[NR][NG];
  longint last_rd_rank[NR];
  int last_rd_rank_b[NR];
  longint last_wr_rank[NR];
  int last_wr_rank_b[NR];
  longint last_rd_any;
  longint t_refab[NR];
  longint last_refpb[NR];
  longint t_mrw[NR];
  longint t_sre[NR];
  longint t_srx[NR];
  longint t_pdx[NR];
  int pstate[NR];
  byte unsigned mr[NR][256];

  // Refresh accounting. The count of a rank starts at one point that the model knows only within
  // [ref_base_lo, ref_base_hi], so the owed bound uses the latest start and the pull-in bound the earliest.
  bit ref_on[NR];
  bit ref_armed[NR];
  longint ref_base_lo[NR];
  longint ref_base_hi[NR];

  // Interval ends of the count in two forms, 0 with the fewest ends (owed bound) and 1 with the most
  // (pull-in bound). Ends after ref_from come every ref_len cycles, ref_ends_at of them by ref_from itself,
  // and ref_ends_before of them until then. A change of length shifts ref_from to the end of the interval
  // in progress.
  longint ref_from[NR][2];
  int ref_len[NR][2];
  longint ref_ends_at[NR][2];
  longint ref_ends_before[NR][2];

  // A repeated initialization changes the interval length at some point from phy_init_start to the first
  // command of the mode-register table (or the end of an empty table). Each form takes the change at the
  // end of that window that keeps it the fewest or the most ends, so both placements pass.
  bit ref_len_pending[NR][2];
  int ref_len_next;
  longint ref_init_end;
  bit ref_switch_exit[NR];
  int refs_ab[NR];
  int refs_pb[NR][8];
  bit ref_late_flag[NR][9];
  longint ref_owed_peak;
  longint ref_ahead_peak;
  longint ref_pair_owed_peak;
  longint ref_pair_ahead_peak;

  // Data and bus schedule
  bit [255:0] store[int];
  bit [127:0] rd_beat[longint];
  bit rd_beat_real[longint];
  int wr_exp_key[longint];
  int wr_exp_beat[longint];
  byte bus_use[longint];

  // Fault injection
  bit drop_next;
  bit stray_next;
  bit stray_done;
  bit drop_done;
  bit flip_next;
  int flip_beat;
  bit [127:0] flip_mask;
  bit zero_background;
  int stored_flips;

  // Column commands to rows at or above ecc_row_min (the ECC region with one rank), counted apart
  int ecc_row_min;
  int n_ecc_rd;
  int n_ecc_wr;

  // Status
  longint cyc;
  bit init_seen;
  longint init_start_t;
  bit init_start_q;
  longint freq_req_t;
  bit freq_active;
  int violations;
  string last_rule;
  string rule_log[$];
  int n_cmd[16];
  int rank_cmds[NR];

  // Power-state statistics per rank
  longint t_pde[NR];
  int pd_entries[NR];
  int sr_entries[NR];
  longint pd_cycles[NR];
  longint sr_cycles[NR];
  longint sr_min_stay[NR];
  longint xsr_min_gap[NR];
  longint xp_min_gap[NR];
  bit wake_pending[NR];
  int freq_changes;
  int freq_aborts;
  int freq_set_seen;
  bit freq_no_ack;
  int rd_rank_log[$];

  // Acknowledge placed by the test: high from cycle freq_ack_at after the request rises, or from cycle
  // freq_ack_after_fall after it falls, whether or not the request still stands (-1 leaves it to freq_delay).
  // An acknowledge counts only when the request is high in its first cycle. A late one is held for
  // freq_late_hold cycles and leaves the device at the old set.
  int freq_ack_at;
  int freq_ack_after_fall;
  int freq_late_hold;
  int freq_late_acks;
  bit freq_req_q;
  bit freq_ack_q;
  bit freq_ack_driven;
  longint freq_fall_t;
  longint freq_ack_t;
  bit freq_ack_with_req;

  // Initialization handshake: keep phy_init_done high once raised, as a PHY must
  bit init_done_hold;

  // A repeated initialization without reset leaves the device as it is, refreshes under way included
  bit reset_since_init;
  int reinits;

  initial begin
    phy_rd_valid = 0;
    phy_rd_data = '0;
    phy_init_done = 0;
    phy_freq_ack = 0;
    org = ARD_ORG_BG;
    two_ranks = 0;
    ref_per_bank = 0;
    ref_check_en = 1;
    init_delay = 20;
    freq_delay = 30;
    active_set = 0;
    cyc = 0;
    violations = 0;
    ref_owed_peak = 0;
    ref_ahead_peak = 0;
    ref_pair_owed_peak = 0;
    ref_pair_ahead_peak = 0;
    freq_changes = 0;
    freq_aborts = 0;
    freq_no_ack = 0;
    freq_ack_at = -1;
    freq_ack_after_fall = -1;
    freq_late_hold = 4;
    freq_late_acks = 0;
    freq_fall_t = -1;
    freq_ack_t = -1;
    init_done_hold = 0;
    reset_since_init = 1;
    reinits = 0;
    for (int r = 0; r < NR; r++) begin
      pd_entries[r] = 0;
      sr_entries[r] = 0;
      pd_cycles[r] = 0;
      sr_cycles[r] = 0;
      sr_min_stay[r] = -1;
      xsr_min_gap[r] = -1;
      xp_min_gap[r] = -1;
    end
    device_reset();
  end

  // Configuration tasks
  function automatic void set_timing(input int set, input int field, input int value);
    tim[set][field] = value;
  endfunction

  function automatic void configure(input int bank_org, input bit ranks2, input bit per_bank);
    org = bank_org;
    two_ranks = ranks2;
    ref_per_bank = per_bank;
  endfunction

  // Place the start of the refresh count once STATUS.RUNNING has been read as 1. It rose after the
  // last command of initialization and no later than now.
  function automatic void running_seen();
    for (int r = 0; r < NR; r++) begin
      if (ref_on[r] && !ref_armed[r]) begin
        ref_armed[r] = 1;
        ref_base_lo[r] = ref_init_end + ref_stagger(r);
        ref_base_hi[r] = cyc + ref_stagger(r);
        ref_forms_start(r);
        if (r == 0 || two_ranks)
          $display("DRAM cycle %0d: rank %0d refresh count starts between cycles %0d and %0d", cyc, r,
                   ref_init_end, cyc);
      end
    end
    ref_len_settle(cyc);
  endfunction

  function automatic void inject_drop();
    drop_next = 1;
    drop_done = 0;
  endfunction

  function automatic void inject_stray();
    stray_next = 1;
    stray_done = 0;
  endfunction

  function automatic void inject_flip(input int beat, input bit [127:0] mask);
    flip_next = 1;
    flip_beat = beat;
    flip_mask = mask;
  endfunction

  function automatic int t(input int field);
    return tim[active_set][field];
  endfunction

  function automatic void viol(input string rule, input string msg);
    violations++;
    last_rule = rule;
    rule_log.push_back(rule);
    if (rule_log.size() > 64) void'(rule_log.pop_front());
    if (violations <= 40) $display("DRAM VIOLATION cycle %0d: %s: %s", cyc, rule, msg);
  endfunction

  // Forget a rank's command history, so that no rule counts from its earlier commands
  function automatic void history_clear(input int r);
    for (int b = 0; b < NB; b++) begin
      t_act[r][b] = NEVER;
      t_rd[r][b] = NEVER;
      t_wr[r][b] = NEVER;
      t_mwr[r][b] = NEVER;
      t_pre[r][b] = NEVER;
      t_prea[r][b] = NEVER;
      ap_closed[r][b] = 0;
      t_ap[r][b] = NEVER;
      t_refpb_bank[r][b] = NEVER;
    end
    for (int g = 0; g < NG; g++) begin
      last_act_g[r][g] = NEVER;
      last_rd_g[r][g]  = NEVER;
      last_wr_g[r][g]  = NEVER;
    end
    faw_q[r].delete();
    last_rd_rank[r] = NEVER;
    last_wr_rank[r] = NEVER;
    t_refab[r] = NEVER;
    last_refpb[r] = NEVER;
    t_mrw[r] = NEVER;
  endfunction

  // Forget the command history of ranks in self-refresh at a frequency change. The switch's SRE came
  // after every bank timer had run out under the old set, so only SR and XSR reach across the change.
  function automatic void sr_history_clear();
    for (int r = 0; r < NR; r++) if (pstate[r] == 2) history_clear(r);
  endfunction

  // Return the device to its power-up state
  function automatic void device_reset();
    for (int r = 0; r < NR; r++) begin
      history_clear(r);
      for (int b = 0; b < NB; b++) begin
        open[r][b] = 0;
        ap_pending[r][b] = 0;
        b_rd[r][b] = 4;
        b_wr[r][b] = 4;
        ap_write[r][b] = 0;
        ap_beats[r][b] = 4;
      end
      for (int g = 0; g < NG; g++) begin
        last_rd_g_b[r][g] = 4;
        last_wr_g_b[r][g] = 4;
      end
      last_rd_rank_b[r] = 4;
      last_wr_rank_b[r] = 4;
      t_sre[r] = NEVER;
      t_srx[r] = NEVER;
      t_pdx[r] = NEVER;
      pstate[r] = 0;
      t_pde[r] = NEVER;
      wake_pending[r] = 0;
      for (int a = 0; a < 256; a++) mr[r][a] = 8'(a ^ 8'ha5 ^ r);
      ref_switch_exit[r] = 0;
    end
    last_rd_any = NEVER;
    rd_beat.delete();
    rd_beat_real.delete();
    wr_exp_key.delete();
    wr_exp_beat.delete();
    bus_use.delete();
    init_seen   = 0;
    freq_active = 0;
  endfunction

  // Restart the refresh count of a rank; armed is 0 while its start is not yet known
  function automatic void ref_restart(input int r, input bit armed, input longint lo, input longint hi);
    ref_on[r] = 1;
    ref_armed[r] = armed;
    ref_base_lo[r] = lo;
    ref_base_hi[r] = hi;
    ref_forms_start(r);
    refs_ab[r] = 0;
    for (int p = 0; p < 8; p++) refs_pb[r][p] = 0;
    for (int i = 0; i < 9; i++) ref_late_flag[r][i] = 0;
  endfunction

  // Interval of the rank count: REFI, or REFIPB in per-bank mode
  function automatic int ref_interval();
    return ref_per_bank ? t(ARD_T_REFIPB) : t(ARD_T_REFI);
  endfunction

  // Start both forms of the count at the latest and the earliest start
  function automatic void ref_forms_start(input int r);
    for (int v = 0; v < 2; v++) begin
      ref_from[r][v] = (v == 0) ? ref_base_hi[r] : ref_base_lo[r];
      ref_len[r][v] = ref_interval();
      ref_ends_at[r][v] = 0;
      ref_ends_before[r][v] = 0;
      ref_len_pending[r][v] = 0;
    end
  endfunction

  // Intervals of a rank's count ended by now, in form v
  function automatic longint ref_ends(input int r, input int v, input longint now);
    if (ref_len[r][v] <= 0) return 0;
    if (now < ref_from[r][v]) return ref_ends_before[r][v];
    return ref_ends_at[r][v] + (now - ref_from[r][v]) / ref_len[r][v];
  endfunction

  // Let the interval in progress at now end with its own length and give the later ones len
  function automatic void ref_len_change(input int r, input int v, input longint now, input int len);
    if (ref_len[r][v] > 0 && now >= ref_from[r][v]) begin
      longint k = (now - ref_from[r][v]) / ref_len[r][v];
      ref_ends_before[r][v] = ref_ends_at[r][v] + k;
      ref_from[r][v] = ref_from[r][v] + (k + 1) * ref_len[r][v];
      ref_ends_at[r][v] = ref_ends_at[r][v] + k + 1;
    end
    ref_len[r][v] = len;
  endfunction

  // Open the window of a repeated initialization's change to the lengths of set 0
  function automatic void ref_len_window(input longint now);
    ref_len_settle(now);
    ref_len_next = ref_per_bank ? tim[0][ARD_T_REFIPB] : tim[0][ARD_T_REFI];
    for (int r = 0; r < NR; r++) begin
      if (!ref_on[r]) continue;
      for (int v = 0; v < 2; v++) begin
        if ((v == 0) == (ref_len_next >= ref_len[r][v])) ref_len_change(r, v, now, ref_len_next);
        else ref_len_pending[r][v] = 1;
      end
    end
  endfunction

  // Close the window: the forms that wait take the new length now
  function automatic void ref_len_settle(input longint now);
    for (int r = 0; r < NR; r++)
    for (int v = 0; v < 2; v++)
    if (ref_len_pending[r][v]) begin
      ref_len_pending[r][v] = 0;
      ref_len_change(r, v, now, ref_len_next);
    end
  endfunction

  // Rank 1 counts from half an interval earlier, so its first interval ends half an interval in
  function automatic int ref_stagger(input int r);
    return (r == 1) ? ref_interval() / 2 - ref_interval() : 0;
  endfunction

  function automatic int group_of(input int b);
    return (org == ARD_ORG_BG) ? (b & 3) : 0;
  endfunction

  function automatic int data_key(input int r, input int b, input int row, input int col);
    return (r << 28) | (b << 24) | ((row & 18'h3ffff) << 6) | (col & 6'h3f);
  endfunction

  // A never-written unit reads as zero when zero_background is set, because zero data has a zero check byte
  function automatic bit [255:0] load_unit(input int k);
    if (store.exists(k)) return store[k];
    if (zero_background) return '0;
    return {8{k * 32'h9e37_79b9 + 32'h7f4a_7c15}};
  endfunction

  // Flip stored bits of one 32-byte unit; the fault stays until the bits are written again
  function automatic void flip_stored(input int k, input bit [255:0] mask);
    store[k] = load_unit(k) ^ mask;
    stored_flips++;
    if (verbose) $display("DRAM cycle %0d: stored bits flipped in unit 0x%0h", cyc, k);
  endfunction

  function automatic void preload_unit(input int k, input bit [255:0] data);
    store[k] = data;
  endfunction

  function automatic bit [255:0] peek_unit(input int k);
    return load_unit(k);
  endfunction

  // Cycle at which an auto-precharge closes its bank
  function automatic longint ap_close(input int r, input int b);
    longint column_end = ap_write[r][b] ? t_ap[r][b] + t(ARD_T_WDLAT) + ap_beats[r][b] + t(ARD_T_WR) :
        t_ap[r][b] + ap_beats[r][b] + t(ARD_T_RTP);
    return max2l(t_act[r][b] + t(ARD_T_RAS), column_end);
  endfunction

  // Check that a closed bank has had its precharge time, from a PRE, a PREA or an auto-precharge
  function automatic bit precharged(input longint now, input int r, input int b);
    return now - t_pre[r][b] >= t(ARD_T_RPPB) && now - t_prea[r][b] >= t(ARD_T_RPAB) &&
        (!ap_closed[r][b] || now - ap_close(r, b) >= t(ARD_T_RPPB));
  endfunction

  // Close banks whose auto-precharge has completed
  function automatic void settle(input longint now);
    for (int r = 0; r < NR; r++)
    for (int b = 0; b < NB; b++)
    if (ap_pending[r][b] && now >= ap_close(r, b)) begin
      ap_pending[r][b] = 0;
      ap_closed[r][b] = 1;
      open[r][b] = 0;
    end
  endfunction

  function automatic void need(input bit ok, input string rule, input string msg);
    if (!ok) viol(rule, msg);
  endfunction

  function automatic void bus_claim(input longint first, input int beats, input byte kind,
                                    input string what);
    for (int k = 0; k < beats; k++) begin
      if (bus_use.exists(first + k))
        viol("data bus", $sformatf(
             "%s data at cycle %0d overlaps %s data",
             what,
             first + k,
             bus_use[first+k] == "W" ? "write" : "read"
             ));
      bus_use[first+k] = kind;
    end
  endfunction

  // Owed bound, checked every cycle from the latest possible start
  function automatic void ref_interval_check(input longint now);
    for (int r = 0; r < NR; r++) begin
      longint owed;
      int total_pb;
      if (!ref_on[r] || !ref_armed[r] || !ref_check_en || pstate[r] == 2 || ref_interval() == 0 ||
          (r == 1 && !two_ranks))
        continue;
      if (!ref_per_bank) begin
        owed = ref_ends(r, 0, now) - refs_ab[r];
        if (owed > ref_owed_peak) ref_owed_peak = owed;
        if (owed > 8 && !ref_late_flag[r][8]) begin
          ref_late_flag[r][8] = 1;
          viol("refresh interval", $sformatf("rank %0d owes %0d all-bank refreshes", r, owed));
        end else if (owed <= 8) ref_late_flag[r][8] = 0;
      end else begin
        total_pb = 0;

        // Each pair is due once per rotation of eight REFIPB intervals
        for (int p = 0; p < 8; p++) begin
          total_pb += refs_pb[r][p];
          owed = ref_ends(r, 0, now) / 8 - refs_pb[r][p];
          if (owed > ref_pair_owed_peak) ref_pair_owed_peak = owed;
          if (owed > 1 && !ref_late_flag[r][p]) begin
            ref_late_flag[r][p] = 1;
            viol("refresh interval", $sformatf(
                 "rank %0d bank pair %0d owes %0d rotations", r, p, owed));
          end else if (owed <= 1) ref_late_flag[r][p] = 0;
        end
        owed = ref_ends(r, 0, now) - total_pb;
        if (owed > ref_owed_peak) ref_owed_peak = owed;
        if (owed > 8 && !ref_late_flag[r][8]) begin
          ref_late_flag[r][8] = 1;
          viol("refresh interval", $sformatf("rank %0d owes %0d per-bank refreshes", r, owed));
        end else if (owed <= 8) ref_late_flag[r][8] = 0;
      end
    end
  endfunction

  // Count the refreshes a rank owes, from the latest possible start of its count
  function automatic int owed_refreshes(input int r);
    int total_pb = 0;
    if (!ref_on[r] || !ref_armed[r] || ref_interval() == 0) return 0;
    if (!ref_per_bank) return int'(ref_ends(r, 0, cyc)) - refs_ab[r];
    for (int p = 0; p < 8; p++) total_pb += refs_pb[r][p];
    return int'(ref_ends(r, 0, cyc)) - total_pb;
  endfunction

  // Allow at most the interval that can end between the entry request and the SRE
  function automatic void sre_owed_check(input int r, input longint now, input string what);
    int owed;
    if (!ref_on[r] || !ref_armed[r] || !ref_check_en || ref_interval() == 0) return;
    owed = owed_refreshes(r);
    need(owed <= 1, "refresh owed at SRE", $sformatf("%s owing %0d %s refreshes", what, owed,
                                                     ref_per_bank ? "per-bank" : "all-bank"));
  endfunction

  // Pull-in bound at each refresh command, from the earliest possible start
  function automatic void ref_pullin_check(input int r, input int pair, input longint now);
    longint ahead;
    int total_pb = 0;
    if (!ref_on[r] || !ref_armed[r] || !ref_check_en || ref_interval() == 0) return;
    if (pair < 0) begin
      ahead = refs_ab[r] - ref_ends(r, 1, now);
      if (ahead > ref_ahead_peak) ref_ahead_peak = ahead;
      need(ahead <= 8, "refresh pull-in", $sformatf("rank %0d is %0d all-bank refreshes ahead", r, ahead));
    end else begin
      ahead = refs_pb[r][pair] - ref_ends(r, 1, now) / 8;
      if (ahead > ref_pair_ahead_peak) ref_pair_ahead_peak = ahead;
      need(ahead <= 2, "refresh pull-in", $sformatf(
           "rank %0d bank pair %0d is %0d rotations ahead", r, pair, ahead));
      for (int p = 0; p < 8; p++) total_pb += refs_pb[r][p];
      ahead = total_pb - ref_ends(r, 1, now);
      if (ahead > ref_ahead_peak) ref_ahead_peak = ahead;
      need(ahead <= 8, "refresh pull-in", $sformatf("rank %0d is %0d per-bank refreshes ahead", r, ahead));
    end
  endfunction

  // Apply one command issued at cycle now
  function automatic void command(input longint now, input int slot, input int code, input int r,
                                  input int bg, input int ba, input int row, input int col,
                                  input bit ap, input bit bl32, input int ma, input int op);
    int b;
    int g;
    int nbeat = bl32 ? 4 : 2;
    string what;
    b = (org == ARD_ORG_BG) ? ((ba & 3) << 2) | (bg & 3) : (org == ARD_ORG_16B) ? (ba & 15) : (ba & 7);
    g = group_of(b);
    what = $sformatf("slot %0d code %0d rank %0d bank %0d row 0x%0h col %0d", slot, code, r, b, row,
                     col);
    if (verbose) $display("DRAM cycle %0d: %s", now, what);
    if (code < 16) n_cmd[code]++;

    // Close a repeated initialization's window at its first table command, or at an access
    if (code == ARD_CMD_MRW || code == ARD_CMD_MRR || code == ARD_CMD_ACT || is_column(4'(code)))
      ref_len_settle(now);

    // Check rank, geometry and state rules common to every command
    need(code >= ARD_CMD_ACT && code <= ARD_CMD_PDX, "command code", what);
    need(init_seen, "command before init", what);
    need(r == 0 || (r == 1 && two_ranks), "rank", what);
    if (r > 1) return;
    rank_cmds[r]++;
    need(!freq_active, "frequency change", $sformatf(
         "%s during the frequency-change handshake", what));
    if (org == ARD_ORG_8B) need(ba < 8 && bg == 0, "bank address", what);
    if (org == ARD_ORG_16B) need(bg == 0, "bank address", what);
    if (org == ARD_ORG_BG) need(ba < 4, "bank address", what);
    if (pstate[r] == 2)
      need(code == ARD_CMD_SRX, "self-refresh", $sformatf("%s while in self-refresh", what));
    if (pstate[r] == 1)
      need(code == ARD_CMD_PDX, "power-down", $sformatf("%s while in power-down", what));
    need(now - t_srx[r] >= t(ARD_T_XSR), "tXSR", what);
    need(now - t_pdx[r] >= t(ARD_T_XP), "tXP", what);
    if (wake_pending[r] && code != ARD_CMD_SRX && code != ARD_CMD_PDX) begin
      wake_pending[r] = 0;
      if (t_srx[r] > t_pdx[r]) begin
        if (xsr_min_gap[r] < 0 || now - t_srx[r] < xsr_min_gap[r]) xsr_min_gap[r] = now - t_srx[r];
      end else begin
        if (xp_min_gap[r] < 0 || now - t_pdx[r] < xp_min_gap[r]) xp_min_gap[r] = now - t_pdx[r];
      end
    end
    need(now - t_refab[r] >= t(ARD_T_RFCAB), "tRFCab", $sformatf("%s during all-bank refresh", what));
    if (code == ARD_CMD_MRW) need(now - t_mrw[r] >= t(ARD_T_MRW), "tMRW", what);
    else need(now - t_mrw[r] >= t(ARD_T_MRD), "tMRD", what);
    settle(now);

    case (code)
      ARD_CMD_ACT: begin
        need(!open[r][b] && !ap_pending[r][b], "ACT to open bank", what);
        need(precharged(now, r, b), "tRP", what);
        need(now - t_act[r][b] >= t(ARD_T_RC), "tRC", what);
        need(now - t_refpb_bank[r][b] >= t(ARD_T_RFCPB), "tRFCpb", $sformatf(
             "%s during refresh of the bank", what));
        for (int gg = 0; gg < NG; gg++)
        need(now - last_act_g[r][gg] >= t(gg == g ? ARD_T_RRDL : ARD_T_RRDS),
             gg == g ? "tRRD_L" : "tRRD_S", what);
        if (faw_q[r].size() == 4) need(now - faw_q[r][0] >= t(ARD_T_FAW), "tFAW", what);
        need(now - last_refpb[r] >= t(ARD_T_RRDL), "REFpb to ACT", what);
        open[r][b] = 1;
        open_row[r][b] = row;
        ap_closed[r][b] = 0;
        t_act[r][b] = now;
        last_act_g[r][g] = now;
        faw_q[r].push_back(now);
        if (faw_q[r].size() > 4) void'(faw_q[r].pop_front());
      end

      ARD_CMD_RD: begin
        need(open[r][b] && !ap_pending[r][b], "RD to closed bank", what);
        need(!open[r][b] || open_row[r][b] == row, "RD row", $sformatf(
             "%s, open row 0x%0h", what, open_row[r][b]));
        need(now - t_act[r][b] >= t(ARD_T_RCD), "tRCD", what);
        need(!bl32 || (col & 1) == 0, "BL32 column", what);
        for (int gg = 0; gg < NG; gg++) begin
          need(now - last_rd_g[r][gg] >= max2(
               last_rd_g_b[r][gg], t(gg == g ? ARD_T_CCDL : ARD_T_CCDS)),
               gg == g ? "tCCD_L RD-RD" : "tCCD_S RD-RD", what);
          need(now - last_wr_g[r][gg] >= t(ARD_T_WDLAT) + last_wr_g_b[r][gg] + t(
               gg == g ? ARD_T_WTRL : ARD_T_WTRS), gg == g ? "tWTR_L" : "tWTR_S", what);
        end
        need(now - last_rd_rank[1-r] >= last_rd_rank_b[1-r] + t(ARD_T_RKRD), "rank gap RD-RD",
             what);
        need(now - last_wr_rank[1-r] >= last_wr_rank_b[1-r] + t(ARD_T_RKWR), "rank gap WR-RD",
             what);
        if (ecc_row_min > 0 && open_row[r][b] >= ecc_row_min) n_ecc_rd++;
        bus_claim(now + t(ARD_T_RDLAT) - PHY_RD_DELAY, nbeat, "R", "RD");
        schedule_read(now, r, b, open_row[r][b], col, nbeat);
        rd_rank_log.push_back(r);
        last_rd_g[r][g] = now;
        last_rd_g_b[r][g] = nbeat;
        last_rd_rank[r] = now;
        last_rd_rank_b[r] = nbeat;
        last_rd_any = now;
        t_rd[r][b] = now;
        b_rd[r][b] = nbeat;
        if (ap) begin
          ap_pending[r][b] = 1;
          t_ap[r][b] = now;
          ap_write[r][b] = 0;
          ap_beats[r][b] = nbeat;
        end
      end

      ARD_CMD_WR, ARD_CMD_MWR: begin
        need(open[r][b] && !ap_pending[r][b], "WR to closed bank", what);
        need(!open[r][b] || open_row[r][b] == row, "WR row", $sformatf(
             "%s, open row 0x%0h", what, open_row[r][b]));
        need(now - t_act[r][b] >= t(ARD_T_RCD), "tRCD", what);
        need(!bl32 || (col & 1) == 0, "BL32 column", what);
        for (int gg = 0; gg < NG; gg++)
        need(now - last_wr_g[r][gg] >= max2(last_wr_g_b[r][gg], t(gg == g ? ARD_T_CCDL : ARD_T_CCDS)
             ), gg == g ? "tCCD_L WR-WR" : "tCCD_S WR-WR", what);
        need(now - last_wr_rank[1-r] >= last_wr_rank_b[1-r] + t(ARD_T_RKWR), "rank gap WR-WR",
             what);
        need(now - last_rd_any >= t(ARD_T_RTW), "tRTW", what);
        if (code == ARD_CMD_MWR) begin
          need(now - t_mwr[r][b] >= t(ARD_T_CCDMW), "tCCDMW", what);
          t_mwr[r][b] = now;
        end
        if (ecc_row_min > 0 && open_row[r][b] >= ecc_row_min) n_ecc_wr++;
        bus_claim(now + t(ARD_T_WDLAT), nbeat, "W", "WR");
        for (int k = 0; k < nbeat; k++) begin
          wr_exp_key[now+t(ARD_T_WDLAT)+k]  = data_key(r, b, open_row[r][b], col + k / 2);
          wr_exp_beat[now+t(ARD_T_WDLAT)+k] = k % 2;
        end
        last_wr_g[r][g] = now;
        last_wr_g_b[r][g] = nbeat;
        last_wr_rank[r] = now;
        last_wr_rank_b[r] = nbeat;
        t_wr[r][b] = now;
        b_wr[r][b] = nbeat;
        if (ap) begin
          ap_pending[r][b] = 1;
          t_ap[r][b] = now;
          ap_write[r][b] = 1;
          ap_beats[r][b] = nbeat;
        end
      end

      ARD_CMD_PRE: begin
        if (open[r][b] && !ap_pending[r][b]) begin
          precharge_checks(now, r, b, what);
          open[r][b] = 0;
          t_pre[r][b] = now;
        end
      end

      ARD_CMD_PREA: begin
        for (int bb = 0; bb < NB; bb++) begin
          if (open[r][bb] && !ap_pending[r][bb]) precharge_checks(now, r, bb, what);
          if (ap_pending[r][bb]) need(0, "PREA with auto-precharge pending", what);
          open[r][bb] = 0;
          ap_pending[r][bb] = 0;
          t_prea[r][bb] = now;
        end
      end

      ARD_CMD_REFAB: begin
        for (int bb = 0; bb < NB; bb++) begin
          need(!open[r][bb] && !ap_pending[r][bb], "REFab with open bank", $sformatf(
               "%s, bank %0d open", what, bb));
          need(precharged(now, r, bb), "tRP before REFab", $sformatf("%s, bank %0d", what, bb));
          need(now - t_refpb_bank[r][bb] >= t(ARD_T_RFCPB), "tRFCpb before REFab", $sformatf(
               "%s, bank %0d", what, bb));
        end
        t_refab[r] = now;
        refs_ab[r]++;
        if (ref_per_bank) for (int p = 0; p < 8; p++) refs_pb[r][p]++;
        ref_pullin_check(r, -1, now);
      end

      ARD_CMD_REFPB: begin
        int pair_b = (org == ARD_ORG_8B) ? -1 : (b ^ 8);
        need(!open[r][b] && !ap_pending[r][b], "REFpb with open bank", what);
        need(precharged(now, r, b), "tRP before REFpb", what);
        need(now - t_refpb_bank[r][b] >= t(ARD_T_RFCPB), "tRFCpb before REFpb", what);
        if (pair_b >= 0) begin
          need(!open[r][pair_b] && !ap_pending[r][pair_b], "REFpb with open pair bank", what);
          need(precharged(now, r, pair_b), "tRP before REFpb", $sformatf("%s, pair bank", what));
          need(now - t_refpb_bank[r][pair_b] >= t(ARD_T_RFCPB), "tRFCpb before REFpb", $sformatf(
               "%s, pair bank", what));
          t_refpb_bank[r][pair_b] = now;
        end
        need(now - last_refpb[r] >= t(ARD_T_PBR2PBR), "tpbR2pbR", what);
        t_refpb_bank[r][b] = now;
        last_refpb[r]   = now;
        if (ref_per_bank) begin
          refs_pb[r][b&7]++;
          ref_pullin_check(r, b & 7, now);
        end
      end

      ARD_CMD_MRW: begin
        mr[r][ma] = 8'(op);
        t_mrw[r]  = now;
        if (!ref_armed[0]) ref_init_end = now;
      end

      ARD_CMD_MRR: begin
        if (!ref_armed[0]) ref_init_end = now;
        bus_claim(now + t(ARD_T_RDLAT) - PHY_RD_DELAY, 2, "R", "MRR");
        rd_beat[now+t(ARD_T_RDLAT)] = {120'd0, mr[r][ma]};
        rd_beat[now+t(ARD_T_RDLAT)+1] = '0;
        rd_beat_real[now+t(ARD_T_RDLAT)] = 1;
        rd_beat_real[now+t(ARD_T_RDLAT)+1] = 1;
      end

      ARD_CMD_SRE: begin
        for (int bb = 0; bb < NB; bb++) begin
          need(!open[r][bb] && !ap_pending[r][bb], "SRE with open bank", $sformatf(
               "%s, bank %0d", what, bb));
          need(precharged(now, r, bb), "tRP before SRE", $sformatf("%s, bank %0d", what, bb));
        end
        need(pstate[r] == 0, "SRE outside idle", what);
        sre_owed_check(r, now, what);
        pstate[r] = 2;
        t_sre[r]  = now;
        sr_entries[r]++;
      end

      ARD_CMD_SRX: begin
        need(pstate[r] == 2, "SRX outside self-refresh", what);
        need(now - t_sre[r] >= t(ARD_T_SR), "tSR", what);
        pstate[r] = 0;
        t_srx[r]  = now;
        sr_cycles[r] += now - t_sre[r];
        if (sr_min_stay[r] < 0 || now - t_sre[r] < sr_min_stay[r]) sr_min_stay[r] = now - t_sre[r];
        wake_pending[r] = 1;

        // The device refreshes itself while in self-refresh, so the count restarts at the exit. The
        // controller restarts a switch's count with the last rank's SRX, one cycle before this one reaches
        // the interface, and staggers rank 1 again.
        if (ref_on[r]) begin
          if (ref_switch_exit[r])
            ref_restart(r, ref_armed[r], now - 2 + ref_stagger(r), now + ref_stagger(r));
          else ref_restart(r, ref_armed[r], now, now);
          ref_switch_exit[r] = 0;
        end
      end

      ARD_CMD_PDE: begin
        need(pstate[r] == 0, "PDE outside idle", what);
        pstate[r] = 1;
        t_pde[r] = now;
        pd_entries[r]++;
      end

      ARD_CMD_PDX: begin
        need(pstate[r] == 1, "PDX outside power-down", what);
        need(now - t_pde[r] >= t(ARD_T_XP), "tXP PDE to PDX", what);
        pstate[r] = 0;
        t_pdx[r]  = now;
        pd_cycles[r] += now - t_pde[r];
        wake_pending[r] = 1;
      end

      default: ;
    endcase
  endfunction

  function automatic bit is_column(input logic [3:0] code);
    return code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR;
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint max2l(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic void precharge_checks(input longint now, input int r, input int b,
                                           input string what);
    need(now - t_act[r][b] >= t(ARD_T_RAS), "tRAS", what);
    need(now - t_rd[r][b] >= b_rd[r][b] + t(ARD_T_RTP), "tRTP", what);
    need(now - t_wr[r][b] >= t(ARD_T_WDLAT) + b_wr[r][b] + t(ARD_T_WR), "tWR", what);
  endfunction

  // Schedule the beats of a read burst, with any requested fault
  function automatic void schedule_read(input longint now, input int r, input int b, input int row,
                                        input int col, input int nbeat);
    longint first = now + t(ARD_T_RDLAT);
    for (int k = 0; k < nbeat; k++) begin
      bit [255:0] unit = load_unit(data_key(r, b, row, col + k / 2));
      bit [127:0] beat = unit[(k%2)*128+:128];
      if (flip_next && k == flip_beat) beat ^= flip_mask;
      if (!drop_next) begin
        rd_beat[first+k] = beat;
        rd_beat_real[first+k] = 1;
      end
    end
    if (flip_next) flip_next = 0;
    if (drop_next) begin
      drop_next = 0;
      drop_done = 1;
      $display("DRAM cycle %0d: read burst to rank %0d bank %0d dropped", now, r, b);
    end
    if (stray_next) begin
      longint at = !rd_beat.exists(first - 1) ? first - 1 : first + nbeat;
      if (!rd_beat.exists(at)) begin
        rd_beat[at] = {4{32'hdead_beef}};
        rd_beat_real[at] = 0;
        stray_next = 0;
        $display("DRAM cycle %0d: stray read beat placed at cycle %0d", now, at);
      end
    end
  endfunction

  // Open the handshake on a rising request
  function automatic void freq_request_seen(input longint now);
    freq_active = 1;
    freq_req_t = now;
    freq_set_seen = phy_freq_set;
    need(init_seen, "frequency change", "request before initialization");
    need(phy_freq_set <= 2, "frequency change", $sformatf("request for set %0d", phy_freq_set));
    need(rd_beat.size() == 0 && wr_exp_key.size() == 0, "frequency change",
         "request with data still due on the bus");
    for (int r = 0; r < NR; r++) begin
      if (r == 0 || two_ranks)
        need(pstate[r] == 2, "frequency change", $sformatf(
             "request while rank %0d is not in self-refresh", r));
      ref_switch_exit[r] = 1;
    end
  endfunction

  // Run the handshake with the acknowledge at the cycle that the test placed. The handshake stays open,
  // and no command may be issued, until the request falls.
  function automatic void freq_placed_ack(input longint now);
    if (!rst_n) begin
      freq_active = 0;
      freq_ack_driven = 0;
      phy_freq_ack <= 0;
      return;
    end
    if (phy_freq_req && !freq_req_q) begin
      freq_request_seen(now);
      freq_fall_t = -1;
    end
    if (freq_active && phy_freq_req)
      need(phy_freq_set == freq_set_seen, "frequency change", "target set changed during the handshake");

    // Take the first cycle of the acknowledge
    if (phy_freq_ack && !freq_ack_q) begin
      freq_ack_t = now;
      freq_ack_with_req = phy_freq_req;
      if (phy_freq_req) begin
        sr_history_clear();
        active_set = freq_set_seen;
        freq_changes++;
        $display("DRAM cycle %0d: acknowledge %0d cycles after the request, frequency change to set %0d",
                 now, now - freq_req_t, freq_set_seen);
      end else begin
        freq_late_acks++;
        $display("DRAM cycle %0d: acknowledge %0d cycles after the request fell, device stays at set %0d",
                 now, now - freq_fall_t, active_set);
      end
    end

    // Close the handshake when the request falls
    if (freq_active && !phy_freq_req) begin
      freq_active = 0;
      if (freq_ack_t < 0 || !freq_ack_with_req) begin
        freq_aborts++;
        $display("DRAM cycle %0d: frequency change to set %0d abandoned by the controller", now,
                 freq_set_seen);
      end
    end

    // Raise the acknowledge for the next cycle at the placed point
    if (!freq_ack_driven && freq_ack_t < 0 &&
        ((freq_ack_at >= 0 && now + 1 == freq_req_t + freq_ack_at) ||
         (freq_ack_after_fall >= 0 && freq_fall_t >= 0 && now + 1 == freq_fall_t + freq_ack_after_fall)))
    begin
      phy_freq_ack <= 1;
      freq_ack_driven = 1;
    end

    // Hold it until the request falls, or for freq_late_hold cycles when it came late
    if (freq_ack_driven && freq_ack_t >= 0 &&
        ((freq_ack_with_req && !phy_freq_req) ||
         (!freq_ack_with_req && now + 1 >= freq_ack_t + freq_late_hold))) begin
      phy_freq_ack <= 0;
      freq_ack_driven = 0;
    end
  endfunction

  // Sample the interface at every rising edge, then drive the next cycle
  always @(posedge clk) begin
    automatic longint now = cyc;

    // Run the init handshake; the first start after a reset resets the device
    if (!rst_n) reset_since_init = 1;
    if (phy_init_start && !init_start_q) begin
      if (reset_since_init) begin
        device_reset();
      end else begin
        reinits++;
        $display("DRAM cycle %0d: repeated initialization from set %0d, device state kept", now,
                 active_set);
      end
      reset_since_init = 0;
      init_start_t = now;

      // Run the interface at set 0 from the start of initialization. Every rule then takes set 0, also
      // against the commands issued before, and the refresh interval changes as it would at a load.
      if (init_seen) ref_len_window(now);
      active_set = 0;
    end
    init_start_q = phy_init_start;
    if (phy_init_start && (now - init_start_t >= init_delay || (init_done_hold && phy_init_done)))
    begin
      if (!init_seen) begin
        init_seen = 1;
        ref_init_end = now;

        // Count refreshes from here; the bounds apply once the controller is seen running, and a
        // later initialization without reset does not restart them
        for (int r = 0; r < NR; r++) if (!ref_on[r]) ref_restart(r, 0, now, now);
      end
      phy_init_done <= 1;
    end else if (!phy_init_start && !init_done_hold) begin
      phy_init_done <= 0;
    end

    // Run the frequency-change handshake
    if (phy_freq_req && !freq_req_q) freq_ack_t = -1;
    if (!phy_freq_req && freq_req_q) freq_fall_t = now;
    if (freq_ack_at >= 0 || freq_ack_after_fall >= 0) begin
      freq_placed_ack(now);
    end else begin
      if (phy_freq_req && !freq_active && !phy_freq_ack) freq_request_seen(now);
      if (!rst_n) begin
        freq_active = 0;
      end else if (freq_active && !phy_freq_req) begin
        // Stay on the old set when the controller gives up waiting
        freq_active = 0;
        freq_aborts++;
        $display("DRAM cycle %0d: frequency change to set %0d abandoned by the controller", now,
                 freq_set_seen);
      end else if (freq_active) begin
        need(phy_freq_set == freq_set_seen, "frequency change",
             "target set changed during the handshake");
      end
      if (freq_active && !freq_no_ack && now - freq_req_t >= freq_delay) begin
        freq_active = 0;
        sr_history_clear();
        active_set  = phy_freq_set;
        freq_changes++;
        phy_freq_ack <= 1;
        freq_ack_t = now + 1;
        freq_ack_with_req = 1;
        $display("DRAM cycle %0d: frequency change to set %0d", now, phy_freq_set);
      end
      if (!phy_freq_req) phy_freq_ack <= 0;
    end
    freq_req_q = phy_freq_req;
    freq_ack_q = phy_freq_ack;

    if (!rst_n) begin
      // Expect nothing from a controller in reset; the first edge may still show the state before reset
      if (now > 0) need(phy_cmd_valid == 2'b00, "reset", "command valid while in reset");
      wr_exp_key.delete();
      wr_exp_beat.delete();
      for (int r = 0; r < NR; r++) begin
        ref_on[r] = 0;
        ref_armed[r] = 0;
      end
    end else begin
      // Keep the column command in slot 0 when a row command shares the cycle
      if (phy_cmd_valid == 2'b11 && is_column(phy_cmd_code[7:4]) && !is_column(phy_cmd_code[3:0]))
        viol("slot order", $sformatf(
             "column command %0d in slot 1 with row command %0d in slot 0",
             phy_cmd_code[7:4],
             phy_cmd_code[3:0]
             ));

      // Take the commands of this cycle in slot order
      for (int s = 0; s < 2; s++)
      if (phy_cmd_valid[s])
        command(now, s, phy_cmd_code[s*4+:4], phy_cmd_rank[s], phy_cmd_bg[s*2+:2],
                phy_cmd_ba[s*4+:4], phy_cmd_row[s*18+:18], phy_cmd_col[s*6+:6], phy_cmd_ap[s],
                phy_cmd_bl32[s], phy_cmd_ma[s*8+:8], phy_cmd_op[s*8+:8]);
      ref_interval_check(now);
    end

    // Store a write beat that is due now
    if (wr_exp_key.exists(now)) begin
      if (!phy_wr_valid) viol("write data", $sformatf("no write beat at cycle %0d", now));
      else begin
        automatic int k = wr_exp_key[now];
        automatic bit [255:0] unit = load_unit(k);
        for (int i = 0; i < 16; i++)
        if (!phy_wr_mask[i]) unit[wr_exp_beat[now]*128+i*8+:8] = phy_wr_data[i*8+:8];
        store[k] = unit;
        if (verbose)
          $display("DRAM cycle %0d: write beat to unit 0x%0h half %0d mask 0x%04h data 0x%032h", now, k,
                   wr_exp_beat[now], phy_wr_mask, phy_wr_data);
      end
      wr_exp_key.delete(now);
      wr_exp_beat.delete(now);
    end else if (rst_n && phy_wr_valid) begin
      viol("write data", $sformatf("write beat at cycle %0d with no WR", now));
    end
    if (bus_use.exists(now)) bus_use.delete(now);

    // Drive the read beat of the next cycle
    cyc = now + 1;
    if (rd_beat.exists(cyc)) begin
      phy_rd_valid <= 1;
      phy_rd_data  <= rd_beat[cyc];
      if (!rd_beat_real[cyc]) stray_done = 1;
      rd_beat.delete(cyc);
      rd_beat_real.delete(cyc);
    end else begin
      phy_rd_valid <= 0;
      phy_rd_data  <= '0;
    end
  end

  // Report the refresh extremes seen against their bounds
  final begin
    if (n_cmd[ARD_CMD_REFAB] + n_cmd[ARD_CMD_REFPB] > 0)
      $display("DRAM refresh: owed at most %0d (bound 8), ahead at most %0d (bound 8)%s", ref_owed_peak,
               ref_ahead_peak, ref_per_bank ? $sformatf(
               ", bank pair owed at most %0d rotations (bound 1), ahead at most %0d (bound 2)",
               ref_pair_owed_peak, ref_pair_ahead_peak) : "");
  end

endmodule
