// Sequencer unit testbench

module tb_seq;

  `include "ard_defs.vh"
  `include "ard_regs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic csr_init_start;
  logic csr_quiesce_req;
  logic [5:0] csr_mrw_count;
  logic [31:0] csr_mrw_entry;
  logic [ARD_TIM_BUS_W-1:0] csr_tim_act;
  logic csr_two_ranks;
  logic phy_init_done;
  logic phy_mrr_valid;
  logic [7:0] phy_mrr_data;
  logic txq_rq_empty;
  logic txq_wq_empty;
  logic bnk_idle;
  logic csr_freq_start = 1'b0;
  logic [1:0] csr_freq_target = 2'd0;
  logic [15:0] csr_freq_timeout = 16'd0;
  logic phy_freq_ack = 1'b0;
  logic bnk_quiet = 1'b1;
  logic ref_owed = 1'b0;

  // Refresh and bank-timer model of the table phases, quiet and empty while off
  logic rm_owed = 1'b0;
  logic rm_quiet = 1'b1;
  logic rm_idle = 1'b1;
  wire seq_freq_busy;
  wire seq_freq_done;
  wire seq_freq_err;
  wire [1:0] seq_freq_cause;
  wire seq_ref_hold;
  wire seq_ref_restart;
  wire seq_running;
  wire seq_init_busy;
  wire seq_quiesced;
  wire seq_init_done;
  wire seq_tim_load;
  wire [1:0] seq_tim_sel;
  wire [4:0] seq_mrw_idx;
  wire seq_mrr_valid;
  wire [7:0] seq_mrr_data;
  wire phy_init_start;
  wire seq_freq_req;
  logic phy_freq_req_q = 1'b0;
  wire phy_freq_req;
  logic seq_freq_ack = 1'b0;
  wire [1:0] phy_freq_set;
  wire seq_own;
  wire seq_cmd_valid;
  wire [3:0] seq_cmd_code;
  wire [0:0] seq_cmd_rank;
  wire [7:0] seq_cmd_ma;
  wire [7:0] seq_cmd_op;

  ard_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_init_start(csr_init_start),
      .csr_quiesce_req(csr_quiesce_req),
      .csr_mrw_count(csr_mrw_count),
      .csr_mrw_entry(csr_mrw_entry),
      .csr_tim_act(csr_tim_act),
      .csr_two_ranks(csr_two_ranks),
      .csr_freq_start(csr_freq_start),
      .csr_freq_target(csr_freq_target),
      .csr_freq_timeout(csr_freq_timeout),
      .phy_init_done(phy_init_done),
      .phy_freq_ack(seq_freq_ack),
      .phy_mrr_valid(phy_mrr_valid),
      .phy_mrr_data(phy_mrr_data),
      .txq_rq_empty(txq_rq_empty),
      .txq_wq_empty(txq_wq_empty),
      .bnk_idle(bnk_idle && rm_idle),
      .bnk_quiet(bnk_quiet && rm_quiet),
      .ref_owed(ref_owed || rm_owed),
      .seq_running(seq_running),
      .seq_init_busy(seq_init_busy),
      .seq_quiesced(seq_quiesced),
      .seq_init_done(seq_init_done),
      .seq_tim_load(seq_tim_load),
      .seq_tim_sel(seq_tim_sel),
      .seq_mrw_idx(seq_mrw_idx),
      .seq_mrr_valid(seq_mrr_valid),
      .seq_mrr_data(seq_mrr_data),
      .seq_freq_busy(seq_freq_busy),
      .seq_freq_done(seq_freq_done),
      .seq_freq_err(seq_freq_err),
      .seq_freq_cause(seq_freq_cause),
      .seq_ref_hold(seq_ref_hold),
      .seq_ref_restart(seq_ref_restart),
      .phy_init_start(phy_init_start),
      .seq_freq_req(seq_freq_req),
      .seq_freq_set(phy_freq_set),
      .seq_own(seq_own),
      .seq_cmd_valid(seq_cmd_valid),
      .seq_cmd_code(seq_cmd_code),
      .seq_cmd_rank(seq_cmd_rank),
      .seq_cmd_ma(seq_cmd_ma),
      .seq_cmd_op(seq_cmd_op)
  );

  always #5 clk = ~clk;

  // PHY handshake registers: the request leaves through one and the acknowledge, passed on only
  // while the request stands at the pins, enters through the other
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_freq_req_q <= 1'b0;
      seq_freq_ack   <= 1'b0;
    end else begin
      phy_freq_req_q <= seq_freq_req;
      seq_freq_ack   <= phy_freq_ack && phy_freq_req_q;
    end
  end
  assign phy_freq_req = phy_freq_req_q && rst_n;

  int unsigned seed;
  int unsigned rnd_state = 32'h7f4a_7c15;
  int passed = 0;
  int failed = 0;
  int cyc = 0;

  // Seeded generator shared by every process
  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  task automatic check(input bit cond, input string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cyc, what);
    end
  endtask

  // Frequency switch state
  logic [1:0] fq_target;
  int fq_new_sr;
  int fq_loads;
  int fq_ack_delay;
  bit fq_acked;
  bit fq_no_ack;
  int fq_quiet_hold;
  int fq_sre_cyc;
  int fq_req_cyc;
  int fq_load_cyc;
  int fq_srx_cyc = -100000;
  int fq_fall_cyc;
  int fq_ack_cyc;
  logic [1:0] ctrl_set = 2'd0;
  logic [1:0] phy_set = 2'd0;
  int fq_restarts;
  int fq_done;
  int fq_errs;
  logic [1:0] fq_last_cause;
  string fq_seen;

  // Register model: MRW table, timing set 0 and the active copy
  logic [31:0] table_mem[0:31];
  int set0_mrw;
  int set0_mrd;
  int set0_rfcab = 60;
  int set0_xsr = 80;
  int rm_cur_rfc = 0;
  bit loaded;

  assign csr_mrw_entry = table_mem[seq_mrw_idx];

  always @(posedge clk) begin
    if (seq_tim_load) begin
      ctrl_set <= seq_tim_sel;
      if (seq_freq_busy) begin
        check(seq_tim_sel == fq_target && fq_acked, "a switch loads its target after the acknowledge");
        csr_tim_act[ARD_T_SR*ARD_TIM_W+:ARD_TIM_W] <= 16'(fq_new_sr);
        fq_loads++;
      end else begin
        check(seq_tim_sel == 2'd0, "initialization loads set 0");
        csr_tim_act <= '0;
        csr_tim_act[ARD_T_MRW*ARD_TIM_W+:ARD_TIM_W] <= 16'(set0_mrw);
        csr_tim_act[ARD_T_MRD*ARD_TIM_W+:ARD_TIM_W] <= 16'(set0_mrd);
        csr_tim_act[ARD_T_RFCAB*ARD_TIM_W+:ARD_TIM_W] <= 16'(set0_rfcab);
        csr_tim_act[ARD_T_XSR*ARD_TIM_W+:ARD_TIM_W] <= 16'(set0_xsr);
        rm_cur_rfc = set0_rfcab;
        loaded <= 1'b1;
      end
    end
  end

  // PHY model: init handshake and mode-register read values
  int init_delay;
  int mrr_due;
  logic [7:0] mrr_value;
  bit init_seen;
  always @(negedge clk) begin
    cyc++;
    phy_mrr_valid = 1'b0;
    if (!phy_init_start) begin
      phy_init_done = 1'b0;
      init_delay = 3 + int'(rnd() % 20);
    end else if (init_delay > 0) begin
      init_delay--;
    end else begin
      phy_init_done = 1'b1;
    end
    if (mrr_due > 0) begin
      mrr_due--;
      if (mrr_due == 0) begin
        phy_mrr_valid = 1'b1;
        phy_mrr_data  = mrr_value;
      end
    end
  end

  // Expected command stream
  typedef struct {
    logic [3:0] code;
    logic rank;
    logic [7:0] ma;
    logic [7:0] op;
    int gap;
  } cmd_t;
  cmd_t want[$];
  int last_cmd_cyc;
  int last_gap;
  logic [3:0] last_code;
  int cmds_seen;
  int done_pulses;
  int mrr_pending;
  logic [7:0] last_mrr;
  bit last_mrr_ok;
  int mrr_returned_cyc;

  function automatic logic [7:0] mrr_reply(input logic rank, input logic [7:0] ma);
    return ma ^ {7'd0, rank} ^ 8'h5a;
  endfunction

  // Build the table and the stream it must produce, optionally with rank 0 in the first entry
  bit first_rank0 = 1'b0;
  task automatic build_table(input int count, input bit two_ranks);
    int used;
    used = (count > 32) ? 32 : count;
    want.delete();
    for (int i = 0; i < 32; i++) begin
      logic [1:0] mask;
      bit is_mrr;
      logic [7:0] ma;
      logic [7:0] op;
      logic [7:0] wait_cycles;
      mask = 2'(rnd());
      if (i == 0 && first_rank0) mask[0] = 1'b1;
      is_mrr = (rnd() % 4) == 0;
      ma = 8'(rnd());
      op = 8'(rnd());
      wait_cycles = ((rnd() % 3) == 0) ? 8'(rnd() % 40) : 8'd0;
      table_mem[i] = '0;
      table_mem[i][ARD_MRW_RANK_LSB+:2] = mask;
      table_mem[i][ARD_MRW_IS_MRR] = is_mrr;
      table_mem[i][ARD_MRW_MA_LSB+:8] = ma;
      table_mem[i][ARD_MRW_OP_LSB+:8] = op;
      table_mem[i][ARD_MRW_WAIT_LSB+:8] = wait_cycles;
      table_mem[i][7:3] = 5'(rnd());
      if (i < used) begin
        for (int r = 0; r < 2; r++) begin
          if (mask[r] && (r == 0 || two_ranks)) begin
            cmd_t c;
            c.code = is_mrr ? ARD_CMD_MRR : ARD_CMD_MRW;
            c.rank = 1'(r);
            c.ma   = ma;
            c.op   = is_mrr ? 8'd0 : op;
            c.gap  = (int'(wait_cycles) > set0_mrd) ? int'(wait_cycles) : set0_mrd;
            want.push_back(c);
          end
        end
      end
    end
    csr_mrw_count = 6'(count);
    csr_two_ranks = two_ranks;
  endtask

  // Frequency switch model: quiet bank timers, owed refreshes and the PHY acknowledge
  always @(negedge clk) begin
    if (!rst_n) begin
      fq_quiet_hold = 0;
      phy_freq_ack  = 1'b0;
    end else begin
      if (fq_quiet_hold > 0) fq_quiet_hold--;
      bnk_quiet = (fq_quiet_hold == 0);
      if (phy_freq_req && !fq_no_ack) begin
        if (fq_ack_delay > 0) begin
          fq_ack_delay--;
        end else if (!phy_freq_ack) begin
          phy_freq_ack = 1'b1;
          phy_set = phy_freq_set;
        end
      end else if (!phy_freq_req) begin
        phy_freq_ack = 1'b0;
      end
    end
  end

  // Check the switch commands and handshake
  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_cmd_valid && seq_freq_busy) begin
        fq_seen = {fq_seen, $sformatf(" %0d/%0d", seq_cmd_code, seq_cmd_rank)};
        check(!phy_freq_req, "no command during the handshake");
        check(seq_ref_hold, "refresh held while the sequencer issues");
        check(bnk_quiet || seq_cmd_rank[0], "first command of a step waits for quiet bank timers");
        if (seq_cmd_code == ARD_CMD_SRE) fq_sre_cyc = cyc;
        if (seq_cmd_code == ARD_CMD_SRX) begin
          check(cyc - fq_load_cyc >= fq_new_sr, "SR of the new set before SRX");
          fq_srx_cyc = cyc;
        end
        fq_quiet_hold = 3 + int'(rnd() % 6);
      end
      if (phy_freq_req) begin
        check(seq_freq_busy && seq_own, "request only inside a switch");
        check(cyc > fq_sre_cyc, "request after the last SRE has left the slot register");
        check(phy_freq_set == fq_target, "target set on phy_freq_set");
        if (fq_req_cyc < 0) fq_req_cyc = cyc;
      end else if (fq_req_cyc >= 0 && fq_fall_cyc < 0) begin
        fq_fall_cyc = cyc;
      end
      if (phy_freq_ack && phy_freq_req && fq_ack_cyc < 0) fq_ack_cyc = cyc;
      if (phy_freq_ack && phy_freq_req) fq_acked = 1'b1;
      if (seq_tim_load && seq_freq_busy) fq_load_cyc = cyc;
      if (seq_ref_restart) fq_restarts++;
      if (seq_freq_done) fq_done++;
      if (seq_freq_err) begin
        fq_errs++;
        fq_last_cause = seq_freq_cause;
      end
      check(!(seq_running && seq_freq_busy), "running and switching exclusive");
    end
  end

  // Check each command against the stream and its spacing
  always @(posedge clk) begin
    if (rst_n) begin
      check(!(seq_running && seq_init_busy), "running and busy exclusive");
      if (seq_cmd_valid && !seq_freq_busy) begin
        cmds_seen++;
        check(seq_own, "command only while owning the slot");
        check(loaded, "command after the timing set load");
        check(mrr_pending == 0, "command after the previous MRR value");
        check(cyc - fq_srx_cyc >= set0_xsr, $sformatf(
              "table command %0d cycles after a switch's SRX, XSR of set 0 %0d", cyc - fq_srx_cyc,
              set0_xsr));
        if (want.size() == 0) begin
          check(1'b0, "command beyond the table");
        end else begin
          check(
              seq_cmd_code == want[0].code && seq_cmd_rank[0] == want[0].rank &&
                    seq_cmd_ma == want[0].ma && seq_cmd_op == want[0].op,
              $sformatf(
              "command %0d rank %0d ma %h op %h want %0d rank %0d ma %h op %h",
              seq_cmd_code,
              seq_cmd_rank,
              seq_cmd_ma,
              seq_cmd_op,
              want[0].code,
              want[0].rank,
              want[0].ma,
              want[0].op
              ));
          if (last_cmd_cyc >= 0) begin
            check(cyc - last_cmd_cyc >= last_gap, $sformatf(
                  "gap %0d want at least %0d", cyc - last_cmd_cyc, last_gap));
            if (last_code == ARD_CMD_MRW && seq_cmd_code == ARD_CMD_MRW) begin
              check(cyc - last_cmd_cyc >= set0_mrw, "tMRW between mode-register writes");
            end
          end
          last_cmd_cyc = cyc;
          last_gap = want[0].gap;
          last_code = seq_cmd_code;
          if (seq_cmd_code == ARD_CMD_MRR) begin
            mrr_pending = 1;
            mrr_value = mrr_reply(seq_cmd_rank[0], seq_cmd_ma);
            mrr_due = 4 + int'(rnd() % 30);
          end
          void'(want.pop_front());
        end
      end
      if (phy_mrr_valid) begin
        mrr_pending = 0;
        last_mrr = phy_mrr_data;
        last_mrr_ok = 1;
        mrr_returned_cyc = cyc;
      end
      if (seq_init_done) begin
        done_pulses++;
        check(want.size() == 0, "every table command issued before done");
        check(mrr_pending == 0, "MRR value returned before done");
        if (last_cmd_cyc >= 0) begin
          check(cyc - last_cmd_cyc >= last_gap, "last entry's wait before done");
        end
      end
    end
  end

  // Refresh model: the owed count rises once per interval, a request reaches the bank unit two
  // cycles after it is made, and the bank unit places the refresh only while the sequencer leaves
  // the slots. Refresh held by the sequencer is neither requested nor counted as owed.
  bit rm_on = 1'b0;
  bit rm_pull;
  int rm_interval;
  int rm_limit;
  int rm_credit;
  int rm_phase;
  int rm_refs;
  int rm_max_owed;
  int rm_last_ref = -100000;
  int rm_last_rfc = 0;
  int rm_table_cyc = -100000;
  bit rm_req_d1;
  bit rm_req_d2;
  always @(posedge clk) begin
    if (!rst_n || !rm_on) begin
      rm_req_d1 = 1'b0;
      rm_req_d2 = 1'b0;
      rm_owed  <= 1'b0;
      rm_quiet <= 1'b1;
      rm_idle  <= 1'b1;
    end else begin
      bit fire;
      bit request;

      // Table commands keep RFCAB of set 0 after a refresh
      if (seq_cmd_valid && !seq_freq_busy) begin
        check(cyc - rm_last_ref >= set0_rfcab, $sformatf(
              "table command %0d cycles after a refresh, RFCAB %0d", cyc - rm_last_ref, set0_rfcab));
        rm_table_cyc = cyc;
      end

      // Place a requested refresh when the slots are free and the last one has ended. Its timer
      // runs with RFCAB of the set active at the time.
      fire = rm_req_d2 && !seq_own && (cyc - rm_last_ref >= rm_last_rfc);
      if (fire) begin
        check(cyc - rm_table_cyc >= set0_mrd, "refresh MRD after a table command");
        rm_last_ref = cyc;
        rm_last_rfc = rm_cur_rfc;
        rm_credit--;
        rm_refs++;
      end

      // Count intervals and check the owed count at each
      rm_phase++;
      if (rm_phase >= rm_interval) begin
        rm_phase = 0;
        rm_credit++;
        check(rm_credit <= ((rm_limit == 0) ? 1 : rm_limit), $sformatf(
              "owed count %0d past REF.LIMIT %0d", rm_credit, rm_limit));
      end
      if (rm_credit > rm_max_owed) rm_max_owed = rm_credit;

      request = !seq_ref_hold && ((rm_credit > 0) || (rm_pull && (rm_credit > -rm_limit)));
      rm_req_d2 = rm_req_d1;
      rm_req_d1 = request;
      rm_owed  <= !seq_ref_hold && (rm_credit > 0);
      rm_quiet <= (cyc + 1 - rm_last_ref >= rm_last_rfc) && !fire;
      rm_idle  <= !(rm_req_d1 || rm_req_d2);
    end
  end

  // Start the refresh model, with RFCAB of the set now active
  task automatic refresh_on(input int interval, input int limit, input int rfc, input bit pull);
    rm_interval = interval;
    rm_limit = limit;
    rm_cur_rfc = rfc;
    rm_pull = pull;
    rm_credit = 0;
    rm_phase = 0;
    rm_max_owed = 0;
    rm_last_ref = -100000;
    rm_last_rfc = 0;
    rm_table_cyc = -100000;
    @(negedge clk);
    rm_on = 1'b1;
  endtask

  task automatic refresh_off();
    @(negedge clk);
    rm_on = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Wait for done and check the final state
  task automatic init_and_check(input string name, input int count, input bit two_ranks);
    int guard;
    int pulses_before;
    build_table(count, two_ranks);
    loaded = 0;
    last_cmd_cyc = -1;
    last_mrr_ok = 0;
    pulses_before = done_pulses;
    @(negedge clk);
    csr_init_start = 1'b1;
    @(negedge clk);
    csr_init_start = 1'b0;
    guard = 0;
    while (done_pulses == pulses_before && guard < 20000) begin
      @(posedge clk);
      if (guard == 3)
        check(!seq_running && seq_init_busy, "busy and stopped during initialization");
      guard++;
    end
    @(posedge clk);
    check(seq_running == !csr_quiesce_req && !seq_init_busy && !seq_own, $sformatf(
          "%s: running after init", name));
    check(done_pulses == pulses_before + 1, $sformatf("%s: one done pulse", name));
    check(want.size() == 0, $sformatf("%s: table walked", name));
    if (last_mrr_ok) begin
      check(seq_mrr_valid && seq_mrr_data == last_mrr, $sformatf("%s: MRR value captured", name));
    end else begin
      check(!seq_mrr_valid, $sformatf("%s: no MRR value", name));
    end
    $display("tb_seq: %s: %0d commands, %0d passed, %0d failed", name, cmds_seen, passed, failed);
  endtask

  // Quiesce with traffic that drains after a while
  task automatic quiesce_and_check(input int drain_cycles);
    @(negedge clk);
    txq_rq_empty = 1'b0;
    bnk_idle = 1'b0;
    csr_quiesce_req = 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(!seq_running, "running drops on quiesce");
    repeat (drain_cycles) begin
      @(posedge clk);
      check(!seq_quiesced, "not quiesced while traffic remains");
    end
    @(negedge clk);
    txq_rq_empty = 1'b1;
    @(posedge clk);
    check(!seq_quiesced, "not quiesced while banks are busy");
    @(negedge clk);
    bnk_idle = 1'b1;
    repeat (3) @(posedge clk);
    check(seq_quiesced && !seq_running, "quiesced once drained");
    @(negedge clk);
    csr_quiesce_req = 1'b0;
    repeat (2) @(posedge clk);
    check(!seq_quiesced && seq_running, "running again after release");
    $display("tb_seq: quiesce: %0d passed, %0d failed", passed, failed);
  endtask

  // Arm the PHY model and the handshake record for one switch
  task automatic fq_arm(input logic [1:0] target, input int new_sr, input int ack_delay, input bit no_ack);
    fq_target = target;
    fq_new_sr = new_sr;
    fq_ack_delay = ack_delay;
    fq_acked = 1'b0;
    fq_no_ack = no_ack;
    fq_req_cyc = -1;
    fq_fall_cyc = -1;
    fq_ack_cyc = -1;
    fq_load_cyc = 0;
    fq_sre_cyc = 0;
    fq_seen = "";
  endtask

  // Request a switch and return when the controller runs again
  task automatic freq_and_check(input string name, input logic [1:0] target, input bit two_ranks,
                                input bit no_ack);
    int guard;
    int errs_before;
    int done_before;
    int restarts_before;
    string want_seen;
    fq_arm(target, 2 + int'(rnd() % 12), 2 + int'(rnd() % 20), no_ack);
    errs_before = fq_errs;
    done_before = fq_done;
    restarts_before = fq_restarts;
    csr_freq_timeout = no_ack ? 16'd40 : 16'd0;

    // Start with queued traffic and an owed refresh
    @(negedge clk);
    txq_rq_empty = 1'b0;
    ref_owed = 1'b1;
    csr_freq_target = target;
    csr_freq_start = 1'b1;
    @(negedge clk);
    csr_freq_start = 1'b0;
    @(posedge clk);
    check(!seq_running && seq_freq_busy, {name, ": running drops, busy rises"});
    repeat (15) @(posedge clk);
    check(!seq_own && !seq_ref_hold, {name, ": slots and refresh kept while traffic drains"});

    // A second request during the switch is refused
    @(negedge clk);
    csr_freq_start = 1'b1;
    @(negedge clk);
    csr_freq_start = 1'b0;
    repeat (2) @(posedge clk);
    check(fq_errs == errs_before + 1 && fq_last_cause == ARD_FREQ_CAUSE_BUSY,
          {name, ": request during a switch refused"});
    @(negedge clk);
    txq_rq_empty = 1'b1;
    repeat (15) @(posedge clk);
    check(!seq_own && !seq_ref_hold, {name, ": slots kept while a refresh is owed"});
    @(negedge clk);
    ref_owed = 1'b0;

    guard = 0;
    while (!seq_running && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    check(seq_running && !seq_freq_busy && !seq_own && !seq_ref_hold, {name, ": running again"});
    repeat (2) @(posedge clk);
    want_seen = two_ranks ? " 6/0 6/1 11/0 11/1 12/0 12/1" : " 6/0 11/0 12/0";
    check(fq_seen == want_seen, $sformatf("%s: commands%s, want%s", name, fq_seen, want_seen));
    check(fq_req_cyc >= 0, {name, ": handshake ran"});
    check(fq_restarts == restarts_before + 1, {name, ": refresh restarted once"});
    if (no_ack) begin
      check(fq_loads == 0, {name, ": no load without an acknowledge"});
      check(fq_errs == errs_before + 2 && fq_last_cause == ARD_FREQ_CAUSE_TIMEOUT,
            {name, ": time-out reported"});
      check(fq_done == done_before, {name, ": no done after a time-out"});
    end else begin
      check(fq_acked && fq_done == done_before + 1, {name, ": load and done"});
      check(fq_errs == errs_before + 1, {name, ": no further error"});
    end
    $display("tb_seq: %s: %0d passed, %0d failed", name, passed, failed);
  endtask

  // Run initialization again a few cycles after a refresh, while quiesced or while running
  task automatic reinit_after_refresh(input string name, input bit quiesced);
    int guard;
    int refs_before;
    refresh_on(250, 2, 30, 1'b0);
    if (quiesced) begin
      @(negedge clk);
      csr_quiesce_req = 1'b1;
    end
    refs_before = rm_refs;
    guard = 0;
    while (rm_refs == refs_before && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    check(rm_refs > refs_before && seq_quiesced == quiesced, {name, ": refresh placed first"});
    repeat (2 + int'(rnd() % 8)) @(posedge clk);
    first_rank0 = 1'b1;
    init_and_check(name, 8, 1'b1);
    first_rank0 = 1'b0;
    if (quiesced) begin
      @(negedge clk);
      csr_quiesce_req = 1'b0;
      repeat (3) @(posedge clk);
      check(seq_running, {name, ": running after release"});
    end
    refresh_off();
  endtask

  // Walk a long table while intervals keep ending
  task automatic table_with_refresh(input string name, input int count, input bit two_ranks,
                                    input int interval, input int limit, input int rfc);
    int refs_before;
    set0_mrw = 10;
    set0_mrd = 30;
    refresh_on(interval, limit, rfc, 1'b1);
    repeat (interval / 2) @(posedge clk);
    refs_before = rm_refs;
    init_and_check(name, count, two_ranks);
    check(rm_refs >= refs_before + 3, $sformatf("%s: %0d refreshes during the table", name,
                                                 rm_refs - refs_before));
    $display("tb_seq: %s: %0d refreshes, owed count at most %0d", name, rm_refs - refs_before,
             rm_max_owed);
    refresh_off();
  endtask

  // Acknowledge offset cycles from the end of the time-out, counted at the pins
  task automatic freq_edge(input int timeout, input int offset);
    int guard;
    int errs_before;
    int done_before;
    int ack_at;
    logic [1:0] set_before;
    logic [1:0] target;
    string name;
    set_before = ctrl_set;
    target = 2'((int'(ctrl_set) + 1 + int'(rnd() % 2)) % 3);
    ack_at = timeout + offset;
    name = $sformatf("acknowledge %0d cycles after the request, time-out %0d", ack_at, timeout);
    fq_arm(target, 2 + int'(rnd() % 6), ack_at, 1'b0);
    phy_set = ctrl_set;
    errs_before = fq_errs;
    done_before = fq_done;
    csr_freq_timeout = 16'(timeout);
    @(negedge clk);
    csr_freq_target = target;
    csr_freq_start = 1'b1;
    @(negedge clk);
    csr_freq_start = 1'b0;
    guard = 0;
    while (!(seq_running && !seq_freq_busy) && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    repeat (2) @(posedge clk);
    check(seq_running && fq_req_cyc >= 0 && fq_fall_cyc > fq_req_cyc, {name, ": handshake ran"});
    if (ack_at <= timeout) begin
      check(fq_ack_cyc == fq_req_cyc + ack_at, {name, ": acknowledge while the request stands"});
      check(fq_fall_cyc == ((ack_at + 3 < timeout + 1) ? fq_req_cyc + ack_at + 3 :
                                                      fq_req_cyc + timeout + 1), $sformatf(
            "%s: request fell %0d cycles after it rose", name, fq_fall_cyc - fq_req_cyc));
      check(fq_done == done_before + 1 && fq_errs == errs_before && ctrl_set == target, $sformatf(
            "%s: switch completes (done %0d, errors %0d, set %0d)", name, fq_done - done_before,
            fq_errs - errs_before, ctrl_set));
    end else begin
      check(fq_ack_cyc < 0, {name, ": no acknowledge after the fall"});
      check(fq_fall_cyc == fq_req_cyc + timeout + 1, $sformatf(
            "%s: request fell %0d cycles after it rose", name, fq_fall_cyc - fq_req_cyc));
      check(fq_errs == errs_before + 1 && fq_last_cause == ARD_FREQ_CAUSE_TIMEOUT &&
                fq_done == done_before && ctrl_set == set_before, {name, ": time-out reported"});
    end
    check(phy_set == ctrl_set, $sformatf("%s: PHY on set %0d, controller on set %0d", name,
                                         phy_set, ctrl_set));
    $display("tb_seq: %s: %0d passed, %0d failed", name, passed, failed);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rnd_state = seed * 32'h9e37_79b9 + 32'h7f4a_7c15;
    $display("tb_seq: seed %0d", seed);
    csr_init_start = 1'b0;
    csr_quiesce_req = 1'b0;
    csr_mrw_count = '0;
    csr_two_ranks = 1'b1;
    txq_rq_empty = 1'b1;
    txq_wq_empty = 1'b1;
    bnk_idle = 1'b1;
    phy_init_done = 1'b0;
    phy_mrr_data = '0;
    mrr_due = 0;
    mrr_pending = 0;
    set0_mrw = 6;
    set0_mrd = 9;

    // Short gaps before the load catch use of a stale active set
    csr_tim_act = '0;
    csr_tim_act[ARD_T_MRW*ARD_TIM_W+:ARD_TIM_W] = 16'd1;
    csr_tim_act[ARD_T_MRD*ARD_TIM_W+:ARD_TIM_W] = 16'd1;
    for (int i = 0; i < 32; i++) table_mem[i] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    check(!seq_running && !phy_init_start && !seq_own, "idle after reset");

    // Initialization with an empty table, then full tables
    init_and_check("empty table", 0, 1'b1);
    quiesce_and_check(10);

    // Second initialization drains traffic first
    @(negedge clk);
    txq_wq_empty = 1'b0;
    set0_mrw = 4;
    set0_mrd = 12;
    fork
      init_and_check("two ranks, 12 entries", 12, 1'b1);
      begin
        repeat (20) @(posedge clk);
        check(!phy_init_start, "init waits for the drain");
        @(negedge clk);
        txq_wq_empty = 1'b1;
      end
    join
    init_and_check("one rank, 20 entries", 20, 1'b0);
    quiesce_and_check(30);
    set0_mrw = 14;
    set0_mrd = 5;
    init_and_check("full table clamps at 32", 45, 1'b1);

    // Re-initialization requested during a quiesce
    @(negedge clk);
    csr_quiesce_req = 1'b1;
    repeat (5) @(posedge clk);
    check(seq_quiesced, "quiesced before re-init");
    init_and_check("re-init while quiesced", 8, 1'b1);
    repeat (3) @(posedge clk);
    check(!seq_running && seq_quiesced, "quiesce request still honoured after re-init");
    @(negedge clk);
    csr_quiesce_req = 1'b0;
    repeat (3) @(posedge clk);
    check(seq_running, "running after release");

    // Reset in mid-sequence returns to idle
    build_table(16, 1'b1);
    @(negedge clk);
    csr_init_start = 1'b1;
    @(negedge clk);
    csr_init_start = 1'b0;
    repeat (60) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    fq_srx_cyc = -100000;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    check(!seq_running && !seq_own && !seq_init_busy && !phy_init_start, "reset in mid-sequence");
    mrr_pending = 0;
    mrr_due = 0;
    init_and_check("init after reset", 10, 1'b1);

    // Frequency switches on two ranks and one, then a PHY that never answers
    fq_loads = 0;
    freq_and_check("switch to set 1", 2'd1, 1'b1, 1'b0);
    freq_and_check("switch to set 2", 2'd2, 1'b1, 1'b0);
    init_and_check("one rank", 4, 1'b0);
    freq_and_check("switch to set 0, one rank", 2'd0, 1'b0, 1'b0);
    fq_loads = 0;
    freq_and_check("PHY time-out", 2'd1, 1'b0, 1'b1);

    // Invalid set, and a request while quiesced
    begin
      int errs_before;
      errs_before = fq_errs;
      @(negedge clk);
      csr_freq_target = 2'd3;
      csr_freq_start = 1'b1;
      @(negedge clk);
      csr_freq_start = 1'b0;
      repeat (3) @(posedge clk);
      check(fq_errs == errs_before + 1 && fq_last_cause == ARD_FREQ_CAUSE_SET && seq_running &&
            !seq_freq_busy, "invalid set refused, still running");
      quiesce_and_check(5);
      @(negedge clk);
      csr_quiesce_req = 1'b1;
      repeat (3) @(posedge clk);
      @(negedge clk);
      csr_freq_target = 2'd1;
      csr_freq_start = 1'b1;
      @(negedge clk);
      csr_freq_start = 1'b0;
      repeat (3) @(posedge clk);
      check(fq_errs == errs_before + 2 && fq_last_cause == ARD_FREQ_CAUSE_BUSY && !seq_freq_busy,
            "request while quiesced refused");
      @(negedge clk);
      csr_quiesce_req = 1'b0;
      repeat (3) @(posedge clk);
    end

    // Reset in the middle of a switch
    @(negedge clk);
    fq_target = 2'd2;
    csr_freq_target = 2'd2;
    csr_freq_start = 1'b1;
    @(negedge clk);
    csr_freq_start = 1'b0;
    fq_no_ack = 1'b1;
    csr_freq_timeout = 16'd0;
    repeat (40) @(posedge clk);
    check(phy_freq_req, "handshake waiting before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    fq_srx_cyc = -100000;
    #1;
    check(!phy_freq_req, "request low on the reset level");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    fq_no_ack = 1'b0;
    repeat (3) @(posedge clk);
    check(!seq_running && !seq_own && !seq_freq_busy && !seq_ref_hold, "reset in mid-switch");
    init_and_check("init after a reset in mid-switch", 6, 1'b1);

    // Repeated initialization against refresh: RFCAB of a refresh just placed, and the owed count
    // through long tables
    reinit_after_refresh("re-init after a refresh, quiesced", 1'b1);
    reinit_after_refresh("re-init after a refresh, running", 1'b0);
    table_with_refresh("long table, two ranks, limit 1", 32, 1'b1, 150, 1, 20);
    table_with_refresh("long table, one rank, limit 0", 32, 1'b0, 120, 0, 30);

    // Acknowledges around the end of the time-out
    for (int offset = -3; offset <= 2; offset++) begin
      freq_edge(10 + int'(rnd() % 20), offset);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_seq failed");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "tb_seq: timeout");
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 40000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_seq: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_seq: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_seq: %0d cycles", wd_cycles);

endmodule
