// QoS unit test

module tb_qos;

  localparam int NPORT = 8;
  localparam int RQ_N = 64;
  localparam int WQ_N = 32;
  localparam int RT_RSV = 4;
  localparam int FILL_RSV = 16;
  localparam int WQ_INT_RSV = 2;
  localparam int CLASS_BE = 0;
  localparam int CLASS_LL = 1;
  localparam int CLASS_RT = 2;
  localparam int AGE_MAX = 16383;

  logic                clk;
  logic                rst_n;
  logic                seq_running;
  logic [   NPORT-1:0] axi_rd_valid;
  logic [NPORT*33-1:0] axi_rd_addr;
  logic [ NPORT*7-1:0] axi_rd_rbl;
  logic [   NPORT-1:0] axi_wr_valid;
  logic [NPORT*33-1:0] axi_wr_addr;
  logic [ NPORT*7-1:0] axi_wr_wbl;
  logic [NPORT*64-1:0] axi_wr_mask;
  logic [   NPORT-1:0] axi_rd_done;
  logic [   NPORT-1:0] map_rd_rank;
  logic [ NPORT*4-1:0] map_rd_bank;
  logic [NPORT*18-1:0] map_rd_row;
  logic [ NPORT*6-1:0] map_rd_col;
  logic [   NPORT-1:0] map_wr_rank;
  logic [ NPORT*4-1:0] map_wr_bank;
  logic [NPORT*18-1:0] map_wr_row;
  logic [ NPORT*6-1:0] map_wr_col;
  logic [ NPORT*2-1:0] csr_qos_class;
  logic [ NPORT*8-1:0] csr_qos_max_rd;
  logic [NPORT*12-1:0] csr_qos_deadline;
  logic [NPORT*16-1:0] csr_qos_rate;
  logic [ NPORT*8-1:0] csr_qos_depth;
  logic [        11:0] csr_age_limit;
  logic                txq_rd_ins_ready;
  logic                txq_wr_ins_ready;
  logic                txq_rd_alloc_valid;
  logic [         5:0] txq_rd_alloc_idx;
  logic [         2:0] txq_rd_alloc_port;
  logic                txq_wr_alloc_valid;
  logic [         4:0] txq_wr_alloc_idx;
  logic [         2:0] txq_wr_alloc_port;
  logic [         1:0] txq_rd_rel_cnt;
  logic [         1:0] txq_wr_rel_cnt;
  logic                txq_fwd_valid;
  logic                bnk_col_issue_valid;
  logic                bnk_col_issue_wr;
  logic [         5:0] bnk_col_issue_idx;
  logic [   NPORT-1:0] qos_rd_ready;
  logic [   NPORT-1:0] qos_wr_ready;
  logic                qos_rd_ins_valid;
  logic [         2:0] qos_rd_ins_port;
  logic [         1:0] qos_rd_ins_class;
  logic [        27:0] qos_rd_ins_laddr;
  logic                qos_rd_ins_rank;
  logic [         3:0] qos_rd_ins_bank;
  logic [        17:0] qos_rd_ins_row;
  logic [         5:0] qos_rd_ins_col;
  logic [         6:0] qos_rd_ins_rbl;
  logic                qos_wr_ins_valid;
  logic [         2:0] qos_wr_ins_port;
  logic [         1:0] qos_wr_ins_class;
  logic [        27:0] qos_wr_ins_laddr;
  logic                qos_wr_ins_rank;
  logic [         3:0] qos_wr_ins_bank;
  logic [        17:0] qos_wr_ins_row;
  logic [         5:0] qos_wr_ins_col;
  logic [         6:0] qos_wr_ins_wbl;
  logic [        63:0] qos_wr_ins_mask;
  logic [    64*8-1:0] qos_rq_age;
  logic [        63:0] qos_rq_due;
  logic [        63:0] qos_rq_aged;
  logic [    32*8-1:0] qos_wq_age;
  logic [        31:0] qos_wq_aged;
  logic                csr_ecc_en;
  logic                ecc_ird_valid;
  logic [         8:0] ecc_ird_tag;
  logic [         1:0] ecc_ird_class;
  logic                ecc_ird_rsv;
  logic [        27:0] map_ird_laddr;
  logic                map_ird_rank;
  logic [         3:0] map_ird_bank;
  logic [        17:0] map_ird_row;
  logic [         5:0] map_ird_col;
  logic                ecc_iwr_valid;
  logic [         1:0] ecc_iwr_src;
  logic [         6:0] ecc_iwr_buf;
  logic [        63:0] ecc_iwr_mask;
  logic [         1:0] ecc_iwr_class;
  logic                ecc_iwr_rsv;
  logic [        27:0] map_iwr_laddr;
  logic                map_iwr_rank;
  logic [         3:0] map_iwr_bank;
  logic [        17:0] map_iwr_row;
  logic [         5:0] map_iwr_col;
  logic                txq_rd_alloc_int;
  logic                qos_ird_ready;
  logic                qos_iwr_ready;
  logic [         1:0] qos_rd_ins_kind;
  logic [         1:0] qos_wr_ins_src;
  logic                qos_wr_ins_rmw;
  logic [        63:0] txq_rq_fill_due;
  logic [        63:0] qos_rq_late;
  logic [        63:0] txq_rq_ecc_wait;
  logic                txq_wr_ins_held;
  logic                qos_wr_ins_line_held;
  logic                qos_init_held;
  logic                txq_wr_ins_wait_valid;
  logic [         4:0] txq_wr_ins_wait_idx;
  logic [        31:0] txq_wq_ready;
  logic                qos_wr_hold_busy;
  logic                qos_wr_drain;

  ard_qos dut (.*);

  // Regulator levels, read by the bucket floor phase
  logic [17:0] bucket_level[NPORT];
  for (genvar gb = 0; gb < NPORT; gb++) begin : g_level
    assign bucket_level[gb] = dut.g_bucket[gb].u_bucket.level_q;
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int n_pass = 0;
  int n_fail = 0;
  int seed = 1;
  int cycle = 0;
  int age_alloc_idx = -1;
  int age_alloc_port = 0;
  int wr_alloc_idx = -1;
  int fresh_rd_checks = 0;
  int fresh_rd_stale = 0;
  int fresh_wr_checks = 0;
  int fresh_wr_stale = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 20) $error("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Reference model state
  int m_level[NPORT];
  int m_out[NPORT];
  bit m_tok_ok[NPORT];
  bit m_lim_ok[NPORT];
  int m_rq_free;
  int m_wq_free;
  int m_rd_ptr[3];
  int m_wr_ptr[3];
  bit m_rd_ins_valid;
  bit m_wr_ins_valid;
  logic [67:0] m_rd_ins;
  logic [132:0] m_wr_ins;
  int rmw_grants = 0;
  bit m_rq_int[RQ_N];
  int m_rt_held;
  int m_fill_held;
  int m_keep_rt;
  int m_keep_shared;
  bit rt_armed = 1'b0;
  int rt_short_checks = 0;
  bit m_rmw_wait;
  bit m_port_due[RQ_N];
  int inherit_cycles = 0;
  int wait_pct = 0;
  bit exp_ird_grant;
  bit exp_rmw;
  bit exp_iwr_grant;
  int int_pct = 0;
  int ird_grants = 0;
  int iwr_grants = 0;
  int m_rd_ins_port;
  int m_wr_ins_port;
  bit m_rd_ins_urgent;
  bit m_wr_ins_urgent;
  bit m_rd_park_valid;
  bit m_wr_park_valid;
  logic [67:0] m_rd_park;
  logic [132:0] m_wr_park;
  int m_rd_park_port;
  int m_wr_park_port;
  bit m_rd_free;
  bit m_wr_free;
  int rd_parks = 0;
  int wr_parks = 0;
  int m_rq_age[RQ_N];
  int m_rq_port[RQ_N];
  int m_wq_age[WQ_N];
  bit m_rq_aged[RQ_N];
  bit m_wq_aged[WQ_N];
  int exp_rd_grant;
  int exp_wr_grant;
  // Insert aging: wait counts, aged flags, the aged pointer and the kind of the last take
  int m_rd_wait[NPORT];
  int m_wr_wait[NPORT];
  bit m_rd_aged[NPORT];
  bit m_wr_aged[NPORT];
  bit m_rd_present[NPORT];
  bit m_wr_present[NPORT];
  int m_rd_aptr;
  int m_wr_aptr;
  bit m_rd_aturn;
  bit m_wr_aturn;
  bit exp_rd_aged_turn;
  bit exp_wr_aged_turn;

  // Model of the per-port write hold
  bit m_held;
  int m_held_wait;
  bit m_held_wait_valid;
  bit m_hold_valid[NPORT];
  int m_hold_seq[NPORT];
  int hold_seq = 0;
  bit m_ins_held;
  bit m_hold_retry[NPORT];
  int m_hold_wait[NPORT];
  logic [132:0] m_hold_data[NPORT];
  bit m_from_hold;
  bit m_wr_park_from;
  bit m_ihold_valid;
  bit m_ihold_retry;
  int m_ihold_wait;
  int m_ihold_seq;
  logic [132:0] m_ihold_data;
  bit exp_ihold_grant;
  int line_moves = 0;
  int ihold_moves = 0;
  bit m_wq_hold_aged[WQ_N];
  bit m_drain;
  bit exp_retry;
  int held_pct = 0;
  int hold_port = -1;
  bit wr_whole_words = 1'b0;
  // Lines of new writes: a small pool makes writes meet on a line, and directed cases pin ports to one
  int line_pool = 0;
  int random_rounds = 0;
  logic [NPORT-1:0] line_ports = '0;
  logic [27:0] line_fixed = '0;
  logic [NPORT-1:0] wr_quiet = '0;
  bit hold_line = 1'b0;
  int hold_moves = 0;
  bit dir_mode = 1'b0;
  bit dir_block = 1'b0;
  bit dir_wait = 1'b0;
  bit iwr_manual = 1'b0;
  int line_order[$];
  int hold_retries = 0;

  // Environment state standing in for the port logic and the queues
  bit rq_used[RQ_N];
  bit wq_used[WQ_N];
  int rq_count;
  int wq_count;
  int env_rd_pending[NPORT];
  int ready_pct;
  int req_pct;
  int rel_pct;
  int done_pct;
  bit queues_hold;
  int fwd_pct;
  int rq_kind[RQ_N];
  bit issue_pend;
  int issue_kind;
  bit fwd_busy;
  bit fwd_new;
  bit fwd_rt;
  int rel_rt;
  bit rel_fill;
  int forwards = 0;

  // Measurement counters
  int rd_grants[NPORT];
  int wr_grants[NPORT];
  int max_seen_out[NPORT];

  function automatic int port_class(input int p);
    int c;
    c = int'(csr_qos_class[p*2+:2]);
    if (c == CLASS_RT || c == CLASS_LL) return c;
    return CLASS_BE;
  endfunction

  // A port write covering part of a 64-bit word needs read-modify-write with ECC on
  function automatic bit wr_rmw(input int p);
    wr_rmw = 1'b0;
    if (csr_ecc_en) begin
      for (int k = 0; k < 8; k++) begin
        logic [7:0] b;
        b = axi_wr_mask[p*64+k*8+:8];
        if (b != 8'h00 && b != 8'hff) wr_rmw = 1'b1;
      end
    end
  endfunction

  function automatic int rate_of(input int p);
    return int'(csr_qos_rate[p*16+:16]);
  endfunction

  function automatic int depth_of(input int p);
    return int'(csr_qos_depth[p*8+:8]);
  endfunction

  // Regulator and limit checks are taken at the clock edge
  function automatic bit token_ok(input int p);
    return m_tok_ok[p];
  endfunction

  // Pick one port: classes in priority order, then a circular search from
  // the class pointer
  function automatic int pick(input bit [NPORT-1:0] offer, input int ptr[3]);
    int order[3];
    order = '{CLASS_RT, CLASS_LL, CLASS_BE};
    foreach (order[o]) begin
      for (int k = 0; k < NPORT; k++) begin
        int p;
        p = (ptr[order[o]] + k) % NPORT;
        if (offer[p] && port_class(p) == order[o]) return p;
      end
    end
    return -1;
  endfunction

  // An aged port that is offered gets every other take, round robin among the aged from a pointer of
  // its own; the other takes go by class
  function automatic int pick_aged(input bit [NPORT-1:0] offer, input bit aged[NPORT], input int ptr[3],
                                   input int aptr, input bit aturn, input bit age_ok, output bit aged_turn);
    aged_turn = 0;
    if (!aturn && age_ok) begin
      for (int k = 0; k < NPORT; k++) begin
        int p;
        p = (aptr + k) % NPORT;
        if (offer[p] && aged[p]) begin
          aged_turn = 1;
          return p;
        end
      end
    end
    return pick(offer, ptr);
  endfunction

  // Count a port's wait since its take; it is aged once the wait reaches AGE
  task automatic age_port(input bit taken, input bit present, inout int wait_count, inout bit aged);
    if (taken) begin
      wait_count = 0;
      aged = 0;
    end else begin
      if (present && wait_count < 4095) wait_count++;
      aged = wait_count >= int'(csr_age_limit);
    end
  endtask

  function automatic logic [27:0] line_of(input logic [132:0] data);
    return data[127:100];
  endfunction

  // An earlier held write of the line, in a port's hold or the internal hold, still waits. Every held
  // write is earlier than a new one, and a returned write keeps the place of its first hold.
  function automatic bit line_waits(input logic [27:0] line, input bit returned, input int seq);
    line_waits = 0;
    for (int k = 0; k < NPORT; k++) begin
      if (m_hold_valid[k] && line_of(m_hold_data[k]) == line && (!returned || m_hold_seq[k] < seq)) line_waits = 1;
    end
    if (m_ihold_valid && line_of(m_ihold_data) == line && (!returned || m_ihold_seq < seq)) line_waits = 1;
  endfunction

  // A port write at the insert is held behind an earlier held write of its line
  function automatic bit model_line_held();
    model_line_held = m_wr_ins_valid && m_wr_ins[132:131] == 2'd0 &&
        line_waits(line_of(m_wr_ins), m_from_hold, m_hold_seq[m_wr_ins_port]);
  endfunction

  task automatic model_eval();
    bit ihold_ready;
    bit ihold_busy;
    bit iwr_block;
    bit [NPORT-1:0] rd_offer;
    bit [NPORT-1:0] wr_offer;
    bit rd_load;
    bit wr_load;
    bit rd_pass;
    bit wr_pass;
    int fill_short;
    int keep_fill;
    int rt_short;
    int keep_rt;
    int keep_shared;
    bit ird_first;
    bit shared_ok;
    int retry_first;
    retry_first = -1;
    for (int q = 0; q < NPORT; q++) begin
      if (m_hold_valid[q] && m_hold_retry[q] && !line_waits(line_of(m_hold_data[q]), 1, m_hold_seq[q]) &&
          (retry_first < 0 || m_hold_seq[q] < m_hold_seq[retry_first]))
        retry_first = q;
    end
    m_rd_free = !m_rd_ins_valid || txq_rd_ins_ready;
    m_wr_free = !m_wr_ins_valid || txq_wr_ins_ready || m_held;
    // A parked request goes back before any new grant
    rd_load = m_rd_free && !m_rd_park_valid;
    wr_load = m_wr_free && !m_wr_park_valid;
    // A fill or write-back may park a held request that is not itself a fill or write-back
    rd_pass = m_rd_free || (!m_rd_park_valid && !m_rd_ins_urgent);
    wr_pass = m_wr_free || (!m_wr_park_valid && !m_wr_ins_urgent);
    // With ECC on, real-time reads leave what the fill reserve still lacks, and every other read also
    // what the real-time reserve lacks. ECC fills leave the real-time reserve only past sixteen.
    fill_short = (m_fill_held < FILL_RSV) ? FILL_RSV - m_fill_held : 0;
    rt_short = (m_rt_held < RT_RSV) ? RT_RSV - m_rt_held : 0;
    keep_rt = fill_short;
    keep_shared = fill_short + rt_short;
    keep_fill = (fill_short == 0) ? rt_short : 0;
    m_keep_rt = keep_rt;
    m_keep_shared = keep_shared;
    // Internal requests go first
    exp_ird_grant = ecc_ird_valid && (ecc_ird_rsv ? (rd_pass && m_rq_free > (csr_ecc_en ? keep_fill : 0)) :
                                      (rd_load && m_rq_free > (csr_ecc_en ? keep_shared : 1)));
    // The internal hold returns ahead of new scrub and init writes, which wait while it is taken
    ihold_ready = m_ihold_valid && m_ihold_retry;
    ihold_busy = m_ihold_valid || (m_held && m_wr_ins[132:131] != 2'd0);
    iwr_block = (ecc_iwr_valid && (ecc_iwr_rsv || !ihold_busy)) || ihold_ready;
    exp_iwr_grant = ecc_iwr_valid && (ecc_iwr_rsv ? (wr_pass && m_wq_free > 0) :
                                      (!ihold_busy && wr_load && m_wq_free > 1));
    exp_ihold_grant = ihold_ready && !(ecc_iwr_valid && ecc_iwr_rsv) && wr_load;
    // A scrub read short of entries lets real-time reads pass with ECC on
    ird_first = ecc_ird_valid && (!csr_ecc_en || ecc_ird_rsv || m_rq_free > keep_shared);
    // Aged read turns wait for an entry of the shared part
    shared_ok = m_rq_free > (csr_ecc_en ? keep_shared + int'(m_rmw_wait) : rt_short);
    for (int p = 0; p < NPORT; p++) begin
      bit credit;
      int keep;
      // Real-time reads within their reserve leave what the fill reserve lacks, every other read what
      // both reserves lack
      if (port_class(p) == CLASS_RT && rt_short > 0) keep = csr_ecc_en ? keep_rt : 0;
      else keep = csr_ecc_en ? keep_shared + int'(m_rmw_wait) : rt_short;
      credit = m_rq_free > keep;
      m_rd_present[p] = seq_running && axi_rd_valid[p];
      m_wr_present[p] = seq_running && axi_wr_valid[p] && !m_hold_valid[p] &&
          !(m_held && m_wr_ins[132:131] == 2'd0 && m_wr_ins_port == p);
      rd_offer[p] = seq_running && rd_load && !ird_first && axi_rd_valid[p] && token_ok(p) &&
          m_lim_ok[p] && credit;
      // A held write returns once its awaited write issued, without a new token or entry, oldest
      // first and ahead of new writes. The port of a write that leaves the insert register for its
      // hold waits too.
      if (retry_first >= 0) begin
        wr_offer[p] = wr_load && !iwr_block && p == retry_first;
      end else if (m_hold_valid[p]) begin
        wr_offer[p] = 0;
      end else begin
        wr_offer[p] = seq_running && wr_load && !iwr_block && axi_wr_valid[p] && token_ok(p) &&
            !(m_held && m_wr_ins[132:131] == 2'd0 && m_wr_ins_port == p) &&
            m_wq_free > (csr_ecc_en ? WQ_INT_RSV : 0) &&
            (!wr_rmw(p) || m_rq_free > keep_shared + 1);
      end
    end
    exp_rd_grant = pick_aged(rd_offer, m_rd_aged, m_rd_ptr, m_rd_aptr, m_rd_aturn, shared_ok, exp_rd_aged_turn);
    exp_wr_grant = pick_aged(wr_offer, m_wr_aged, m_wr_ptr, m_wr_aptr, m_wr_aturn, 1'b1, exp_wr_aged_turn);
    exp_retry = exp_wr_grant >= 0 && m_hold_valid[exp_wr_grant];
    exp_rmw = exp_wr_grant >= 0 && !exp_retry && wr_rmw(exp_wr_grant);
  endtask

  task automatic model_commit();
    int p;
    bit held_old;
    bit from_old;
    // Regulators
    for (p = 0; p < NPORT; p++) begin
      int cap;
      // The bucket holds at least two tokens and offers the port only on two
      cap = (depth_of(p) < 2 ? 2 : depth_of(p)) * 256;
      if (rate_of(p) == 0) begin
        m_level[p] = cap;
      end else begin
        m_level[p] = m_level[p] + rate_of(p);
        if (m_level[p] > cap) m_level[p] = cap;
        if (exp_rd_grant == p) m_level[p] -= 256;
        if (exp_wr_grant == p && !exp_retry) m_level[p] -= 256;
      end
      if (exp_rd_grant == p) m_out[p]++;
      if (axi_rd_done[p]) m_out[p]--;
      begin
        int ahead;
        ahead = m_level[p] + rate_of(p);
        if (ahead > cap) ahead = cap;
        m_tok_ok[p] = rate_of(p) == 0 || ahead >= 512;
      end
      m_lim_ok[p] = int'(csr_qos_max_rd[p*8+:8]) == 0 || m_out[p] < int'(csr_qos_max_rd[p*8+:8]);
    end
    // Wait counts and the kind of each take
    for (int q = 0; q < NPORT; q++) begin
      age_port(exp_rd_grant == q, m_rd_present[q], m_rd_wait[q], m_rd_aged[q]);
      age_port(exp_wr_grant == q, m_wr_present[q], m_wr_wait[q], m_wr_aged[q]);
    end
    if (exp_rd_grant >= 0) m_rd_aturn = exp_rd_aged_turn;
    if (exp_wr_grant >= 0) m_wr_aturn = exp_wr_aged_turn;
    // Pointers and insert registers
    if (exp_rd_grant >= 0) begin
      p = exp_rd_grant;
      if (exp_rd_aged_turn) m_rd_aptr = (p + 1) % NPORT;
      else m_rd_ptr[port_class(p)] = (p + 1) % NPORT;
      m_rd_ins_valid = 1;
      m_rd_ins_port = p;
      m_rd_ins_urgent = 0;
      m_rd_ins = {
        2'd0,
        csr_qos_class[p*2+:2],
        axi_rd_addr[p*33+5+:28],
        map_rd_rank[p],
        map_rd_bank[p*4+:4],
        map_rd_row[p*18+:18],
        map_rd_col[p*6+:6],
        axi_rd_rbl[p*7+:7]
      };
    end else if (exp_ird_grant) begin
      if (!m_rd_free) begin
        m_rd_park_valid = 1;
        m_rd_park = m_rd_ins;
        m_rd_park_port = m_rd_ins_port;
        rd_parks++;
      end
      m_rd_ins_valid = 1;
      m_rd_ins_port = 0;
      m_rd_ins_urgent = ecc_ird_rsv;
      m_rd_ins = {
        ecc_ird_tag[8:7],
        ecc_ird_class,
        map_ird_laddr,
        map_ird_rank,
        map_ird_bank,
        map_ird_row,
        map_ird_col,
        ecc_ird_tag[6:0]
      };
    end else if (m_rd_free && m_rd_park_valid) begin
      m_rd_ins_valid = 1;
      m_rd_ins = m_rd_park;
      m_rd_ins_port = m_rd_park_port;
      m_rd_ins_urgent = 0;
      m_rd_park_valid = 0;
    end else if (txq_rd_ins_ready) begin
      m_rd_ins_valid = 0;
    end
    // Hold state: a write held in the previous cycle and not taken now moves to its port's hold, or
    // to the internal hold for a scrub or init write. A returned write keeps its first place.
    held_old = m_held;
    from_old = m_from_hold;
    begin
      bit held_next;
      bit issue_wr;
      issue_wr = bnk_col_issue_valid && bnk_col_issue_wr;
      held_next = txq_wr_ins_held && m_wr_ins_valid && m_wr_ins[132:131] != 2'd1 && !m_held && !exp_iwr_grant &&
          !exp_ihold_grant;
      for (int e = 0; e < WQ_N; e++) m_wq_hold_aged[e] = 0;
      for (int q = 0; q < NPORT; q++) begin
        if (m_hold_valid[q] && !m_hold_retry[q]) m_wq_hold_aged[m_hold_wait[q]] = 1;
      end
      if (m_ihold_valid && !m_ihold_retry) m_wq_hold_aged[m_ihold_wait] = 1;
      // Drain while an awaited write is ready
      m_drain = 0;
      for (int e = 0; e < WQ_N; e++) if (m_wq_hold_aged[e] && txq_wq_ready[e]) m_drain = 1;
      if (m_ins_held && m_held_wait_valid && txq_wq_ready[m_held_wait]) m_drain = 1;
      m_ins_held = txq_wr_ins_held;
      // Returns and awaited WRs
      for (int q = 0; q < NPORT; q++) begin
        if (q == exp_wr_grant && exp_retry) begin
          m_hold_valid[q] = 0;
          m_hold_retry[q] = 0;
          hold_retries++;
        end else if (m_hold_valid[q] && issue_wr && int'(bnk_col_issue_idx[4:0]) == m_hold_wait[q]) begin
          m_hold_retry[q] = 1;
        end
      end
      if (exp_ihold_grant) begin
        m_ihold_valid = 0;
        m_ihold_retry = 0;
      end else if (m_ihold_valid && issue_wr && int'(bnk_col_issue_idx[4:0]) == m_ihold_wait) begin
        m_ihold_retry = 1;
      end
      // Move
      if (m_held && !txq_wr_ins_ready) begin
        if (m_wr_ins[132:131] == 2'd0) begin
          if (!from_old) m_hold_seq[m_wr_ins_port] = hold_seq++;
          if (line_waits(line_of(m_wr_ins), from_old, m_hold_seq[m_wr_ins_port])) line_moves++;
          m_hold_valid[m_wr_ins_port] = 1;
          m_hold_data[m_wr_ins_port] = m_wr_ins;
          m_hold_wait[m_wr_ins_port] = m_held_wait;
          m_hold_retry[m_wr_ins_port] = !m_held_wait_valid ||
              (issue_wr && int'(bnk_col_issue_idx[4:0]) == m_held_wait);
          hold_moves++;
        end else begin
          if (!from_old) m_ihold_seq = hold_seq++;
          m_ihold_valid = 1;
          m_ihold_data = m_wr_ins;
          m_ihold_wait = m_held_wait;
          m_ihold_retry = !m_held_wait_valid || (issue_wr && int'(bnk_col_issue_idx[4:0]) == m_held_wait);
          ihold_moves++;
        end
      end
      // The returned mark travels with the request, through the park register too
      if (exp_wr_grant >= 0 || exp_iwr_grant || exp_ihold_grant) m_from_hold = exp_retry || exp_ihold_grant;
      else if (m_wr_free && m_wr_park_valid) m_from_hold = m_wr_park_from;
      m_held = held_next;
      m_held_wait = int'(txq_wr_ins_wait_idx);
      m_held_wait_valid = txq_wr_ins_wait_valid;
    end
    if (exp_wr_grant >= 0) begin
      if (exp_wr_aged_turn) m_wr_aptr = (exp_wr_grant + 1) % NPORT;
      else m_wr_ptr[port_class(exp_wr_grant)] = (exp_wr_grant + 1) % NPORT;
    end
    if (exp_retry) begin
      p = exp_wr_grant;
      m_wr_ins_valid = 1;
      m_wr_ins_port = p;
      m_wr_ins_urgent = 0;
      m_wr_ins = m_hold_data[p];
    end else if (exp_wr_grant >= 0) begin
      p = exp_wr_grant;
      m_wr_ins_valid = 1;
      m_wr_ins_port = p;
      m_wr_ins_urgent = 0;
      m_wr_ins = {
        2'd0,
        wr_rmw(p),
        csr_qos_class[p*2+:2],
        axi_wr_addr[p*33+5+:28],
        map_wr_rank[p],
        map_wr_bank[p*4+:4],
        map_wr_row[p*18+:18],
        map_wr_col[p*6+:6],
        axi_wr_wbl[p*7+:7],
        axi_wr_mask[p*64+:64]
      };
    end else if (exp_ihold_grant) begin
      m_wr_ins_valid = 1;
      m_wr_ins_port = 0;
      m_wr_ins_urgent = 0;
      m_wr_ins = m_ihold_data;
    end else if (exp_iwr_grant) begin
      if (!m_wr_free) begin
        m_wr_park_valid = 1;
        m_wr_park = m_wr_ins;
        m_wr_park_port = m_wr_ins_port;
        m_wr_park_from = from_old;
        wr_parks++;
      end
      m_wr_ins_valid = 1;
      m_wr_ins_port = 0;
      m_wr_ins_urgent = ecc_iwr_rsv;
      m_wr_ins = {
        ecc_iwr_src,
        1'b0,
        ecc_iwr_class,
        map_iwr_laddr,
        map_iwr_rank,
        map_iwr_bank,
        map_iwr_row,
        map_iwr_col,
        ecc_iwr_buf,
        ecc_iwr_mask
      };
    end else if (m_wr_free && m_wr_park_valid) begin
      m_wr_ins_valid = 1;
      m_wr_ins = m_wr_park;
      m_wr_ins_port = m_wr_park_port;
      m_wr_ins_urgent = 0;
      m_wr_park_valid = 0;
    end else if (txq_wr_ins_ready || held_old) begin
      m_wr_ins_valid = 0;
    end
    // Credits
    m_rq_free = m_rq_free - ((exp_rd_grant >= 0 || exp_ird_grant) ? 1 : 0) - (exp_rmw ? 1 : 0) +
        int'(txq_rd_rel_cnt);
    if (exp_rmw) rmw_grants++;
    m_fill_held = m_fill_held + int'(exp_ird_grant && ecc_ird_rsv) - int'(rel_fill);
    m_rt_held = m_rt_held + int'(exp_rd_grant >= 0 && port_class(exp_rd_grant) == CLASS_RT) - rel_rt;
    m_rmw_wait = 0;
    for (int q = 0; q < NPORT; q++) if (axi_wr_valid[q] && wr_rmw(q)) m_rmw_wait = 1;
    m_wq_free = m_wq_free - (((exp_wr_grant >= 0 && !exp_retry) || exp_iwr_grant) ? 1 : 0) + int'(txq_wr_rel_cnt);
    // Entry ages
    for (int e = 0; e < RQ_N; e++) begin
      if (txq_rd_alloc_valid && int'(txq_rd_alloc_idx) == e) begin
        m_rq_age[e]  = 0;
        m_rq_port[e] = int'(txq_rd_alloc_port);
        m_rq_int[e]  = txq_rd_alloc_int;
      end else if (m_rq_age[e] < AGE_MAX) begin
        m_rq_age[e]++;
      end
      m_rq_aged[e] = m_rq_age[e] >= int'(csr_age_limit);
      m_port_due[e] = port_class(m_rq_port[e]) == CLASS_RT && int'(csr_qos_class[m_rq_port[e]*2+:2])
          == CLASS_RT && m_rq_age[e] >= int'(csr_qos_deadline[m_rq_port[e]*12+:12]);
      if (m_port_due[e] && !m_rq_int[e] && txq_rq_ecc_wait[e]) inherit_cycles++;
    end
    for (int e = 0; e < WQ_N; e++) begin
      if (txq_wr_alloc_valid && int'(txq_wr_alloc_idx) == e) m_wq_age[e] = 0;
      else if (m_wq_age[e] < AGE_MAX) m_wq_age[e]++;
      m_wq_aged[e] = m_wq_age[e] >= int'(csr_age_limit) || m_wq_hold_aged[e];
    end
  endtask

  task automatic compare_outputs();
    logic [NPORT-1:0] exp_rd_ready;
    logic [NPORT-1:0] exp_wr_ready;
    exp_rd_ready = (exp_rd_grant >= 0) ? (8'd1 << exp_rd_grant) : 8'd0;
    exp_wr_ready = (exp_wr_grant >= 0 && !exp_retry) ? (8'd1 << exp_wr_grant) : 8'd0;
    check(dut.wr_grant == ((exp_wr_grant >= 0) ? (8'd1 << exp_wr_grant) : 8'd0), $sformatf(
          "write arbiter grant %b, model port %0d", dut.wr_grant, exp_wr_grant));
    check(qos_ird_ready == exp_ird_grant && qos_iwr_ready == exp_iwr_grant, $sformatf(
          "internal grants %b%b, model %b%b", qos_ird_ready, qos_iwr_ready, exp_ird_grant,
          exp_iwr_grant));
    check(qos_rd_ready == exp_rd_ready, $sformatf(
          "read grant %b, model %b", qos_rd_ready, exp_rd_ready));
    check(qos_wr_ready == exp_wr_ready, $sformatf(
          "write grant %b, model %b", qos_wr_ready, exp_wr_ready));
    check(qos_rd_ins_valid == m_rd_ins_valid, "read insert valid");
    if (m_rd_ins_valid) begin
      check(
          int'(qos_rd_ins_port) == m_rd_ins_port && {qos_rd_ins_kind, qos_rd_ins_class, qos_rd_ins_laddr, qos_rd_ins_rank,
            qos_rd_ins_bank, qos_rd_ins_row, qos_rd_ins_col, qos_rd_ins_rbl} == m_rd_ins,
          "read insert fields");
    end
    check(qos_wr_ins_valid == m_wr_ins_valid, "write insert valid");
    begin
      bit busy;
      busy = (m_wr_ins_valid && m_from_hold) || m_ihold_valid;
      for (int q = 0; q < NPORT; q++) if (m_hold_valid[q]) busy = 1;
      check(qos_wr_ins_line_held == model_line_held(), $sformatf("line hold %b, model %b", qos_wr_ins_line_held,
                                                               model_line_held()));
      check(qos_wr_hold_busy == busy && qos_wr_drain == m_drain, $sformatf(
            "hold busy %b drain %b, model %b %b", qos_wr_hold_busy, qos_wr_drain, busy, m_drain));
    end
    if (m_wr_ins_valid) begin
      check(
          int'(qos_wr_ins_port) == m_wr_ins_port && {qos_wr_ins_src, qos_wr_ins_rmw, qos_wr_ins_class, qos_wr_ins_laddr, qos_wr_ins_rank,
            qos_wr_ins_bank, qos_wr_ins_row, qos_wr_ins_col, qos_wr_ins_wbl, qos_wr_ins_mask} == m_wr_ins,
          $sformatf("write insert fields: port %0d %h, model port %0d %h", qos_wr_ins_port, {qos_wr_ins_src,
                    qos_wr_ins_rmw, qos_wr_ins_class, qos_wr_ins_laddr, qos_wr_ins_rank, qos_wr_ins_bank, qos_wr_ins_row,
                    qos_wr_ins_col, qos_wr_ins_wbl, qos_wr_ins_mask}, m_wr_ins_port, m_wr_ins));
    end
  endtask

  // Build the pick key's age field: aged entries above the rest, in 128-cycle steps past the limit
  function automatic int model_view(input int age);
    if (age >= int'(csr_age_limit)) return 128 + (age - int'(csr_age_limit)) / 128;
    return (age > 127) ? 127 : age;
  endfunction

  // Compare the entry flags with the queue's inputs of this cycle applied. An entry allocated in this
  // cycle starts its count in the next one, so it is neither due, late nor aged and its view is 0,
  // whatever its previous occupant showed. A read waiting for check bytes is late but not due, and the
  // queue names the fills that inherit.
  task automatic compare_ages();
    bit ok;
    ok = 1;
    for (int e = 0; e < RQ_N; e++) begin
      bit fresh;
      int view;
      bit aged;
      bit late;
      bit due;
      fresh = txq_rd_alloc_valid && int'(txq_rd_alloc_idx) == e;
      view = fresh ? 0 : model_view(m_rq_age[e]);
      aged = !fresh && m_rq_aged[e];
      late = !fresh && m_port_due[e] && !m_rq_int[e];
      due = (late && !txq_rq_ecc_wait[e]) || txq_rq_fill_due[e];
      if (fresh) begin
        fresh_rd_checks++;
        if (m_port_due[e] || m_rq_aged[e]) fresh_rd_stale++;
      end
      if (int'(qos_rq_age[e*8+:8]) != view || qos_rq_aged[e] != aged || qos_rq_due[e] != due ||
          qos_rq_late[e] != late) begin
        ok = 0;
        if (n_fail < 5)
          $display(
              "entry %0d%s age %0d/%0d aged %0d/%0d due %0d/%0d late %0d/%0d",
              e,
              fresh ? " in its allocation cycle" : "",
              qos_rq_age[e*8+:8],
              view,
              qos_rq_aged[e],
              aged,
              qos_rq_due[e],
              due,
              qos_rq_late[e],
              late
          );
      end
    end
    for (int e = 0; e < WQ_N; e++) begin
      bit fresh;
      int view;
      bit aged;
      fresh = txq_wr_alloc_valid && int'(txq_wr_alloc_idx) == e;
      view = fresh ? 0 : model_view(m_wq_age[e]);
      // A write that a held write waits for counts as aged from the hold, whatever its age
      aged = fresh ? m_wq_hold_aged[e] : m_wq_aged[e];
      if (fresh) begin
        fresh_wr_checks++;
        if (m_wq_age[e] >= int'(csr_age_limit)) fresh_wr_stale++;
      end
      if (int'(qos_wq_age[e*8+:8]) != view || qos_wq_aged[e] != aged) begin
        ok = 0;
        if (n_fail < 5)
          $display("write entry %0d%s age %0d/%0d aged %0d/%0d", e, fresh ? " in its allocation cycle" : "",
                   qos_wq_age[e*8+:8], view, qos_wq_aged[e], aged);
      end
    end
    check(ok, "entry age, aged, due and late flags");
  endtask

  task automatic new_read(input int p);
    // Return-buffer space bounds a port's reads in flight
    axi_rd_valid[p] = ($urandom_range(0, 99) < req_pct) && env_rd_pending[p] < 40;
    axi_rd_addr[p*33+:33] = {$urandom(), 1'b0} & 33'h1_ffff_ffc0;
    axi_rd_rbl[p*7+:7] = 7'($urandom());
    map_rd_rank[p] = 1'($urandom());
    map_rd_bank[p*4+:4] = 4'($urandom());
    map_rd_row[p*18+:18] = 18'($urandom());
    map_rd_col[p*6+:6] = 6'($urandom());
  endtask

  task automatic new_write(input int p);
    axi_wr_valid[p] = ($urandom_range(0, 99) < req_pct) && !wr_quiet[p];
    axi_wr_addr[p*33+:33] = {$urandom(), 1'b0} & 33'h1_ffff_ffe0;
    if (line_ports[p]) axi_wr_addr[p*33+5+:28] = line_fixed;
    else if (line_pool > 0) axi_wr_addr[p*33+5+:28] = 28'($urandom_range(0, line_pool - 1));
    axi_wr_wbl[p*7+:7] = 7'($urandom());
    axi_wr_mask[p*64+:64] = wr_whole_words ? '1 : {$urandom(), $urandom()};
    map_wr_rank[p] = 1'($urandom());
    map_wr_bank[p*4+:4] = 4'($urandom());
    map_wr_row[p*18+:18] = 18'($urandom());
    map_wr_col[p*6+:6] = 6'($urandom());
  endtask

  function automatic int take_free_rq();
    int start;
    start = $urandom_range(0, RQ_N - 1);
    for (int k = 0; k < RQ_N; k++) begin
      if (!rq_used[(start+k)%RQ_N]) begin
        rq_used[(start+k)%RQ_N] = 1;
        return (start + k) % RQ_N;
      end
    end
    return -1;
  endfunction

  function automatic int take_free_wq();
    int start;
    start = $urandom_range(0, WQ_N - 1);
    for (int k = 0; k < WQ_N; k++) begin
      if (!wq_used[(start+k)%WQ_N]) begin
        wq_used[(start+k)%WQ_N] = 1;
        return (start + k) % WQ_N;
      end
    end
    return -1;
  endfunction

  // Advance the environment after a clock edge
  task automatic new_ird();
    ecc_ird_valid = $urandom_range(0, 99) < int_pct;
    ecc_ird_tag = {2'($urandom_range(1, 3)), 7'($urandom())};
    ecc_ird_class = 2'($urandom_range(0, 2));
    // The cache has at most one fill queued for each of its 16 lines
    ecc_ird_rsv = 1'($urandom()) && m_fill_held < FILL_RSV;
    map_ird_laddr = 28'($urandom());
    map_ird_rank = 1'($urandom());
    map_ird_bank = 4'($urandom());
    map_ird_row = 18'($urandom());
    map_ird_col = 6'($urandom());
  endtask

  task automatic new_iwr();
    ecc_iwr_valid = $urandom_range(0, 99) < int_pct;
    ecc_iwr_src = 2'($urandom_range(1, 3));
    ecc_iwr_buf = 7'($urandom());
    ecc_iwr_mask = {$urandom(), $urandom()};
    ecc_iwr_class = 2'($urandom_range(0, 2));
    ecc_iwr_rsv = (ecc_iwr_src == 2'd1);
    map_iwr_laddr = (line_pool > 0) ? 28'($urandom_range(0, line_pool - 1)) : 28'($urandom());
    map_iwr_rank = 1'($urandom());
    map_iwr_bank = 4'($urandom());
    map_iwr_row = 18'($urandom());
    map_iwr_col = 6'($urandom());
  endtask

  task automatic env_update(input logic [NPORT-1:0] rd_taken, input logic [NPORT-1:0] wr_taken,
                            input bit rd_inserted, input int rd_port, input bit wr_inserted,
                            input int wr_port, input bit ird_taken, input bit iwr_taken,
                            input bit rd_ins_int, input bit rd_ins_rt, input bit wr_ins_rmw,
                            input bit rd_ins_fill);
    int freed;
    // Internal requests hold until granted
    if (ird_taken || !ecc_ird_valid) new_ird();
    if ((iwr_taken || !ecc_iwr_valid) && !iwr_manual) new_iwr();
    // Port requests: next one after a handshake, idle ones may start
    for (int p = 0; p < NPORT; p++) begin
      if (rd_taken[p]) begin
        env_rd_pending[p]++;
        new_read(p);
      end else if (!axi_rd_valid[p]) begin
        new_read(p);
      end
      if (wr_taken[p] || !axi_wr_valid[p]) new_write(p);
    end
    // Read completions
    for (int p = 0; p < NPORT; p++) begin
      axi_rd_done[p] = env_rd_pending[p] > 0 && $urandom_range(0, 99) < done_pct;
      if (axi_rd_done[p]) env_rd_pending[p]--;
    end
    // Queue allocation or forward one cycle after the insert handshake
    txq_rd_alloc_valid = 0;
    txq_fwd_valid = 0;
    fwd_new = 0;
    if (rd_inserted && !rd_ins_int && !fwd_busy && $urandom_range(0, 99) < fwd_pct) begin
      txq_fwd_valid = 1;
      fwd_busy = 1;
      fwd_new = 1;
      fwd_rt = rd_ins_rt;
      forwards++;
      rq_count++;
    end else if (rd_inserted) begin
      int idx;
      idx = take_free_rq();
      check(idx >= 0, "read insert with a free queue entry");
      if (idx >= 0) begin
        rq_count++;
        rq_kind[idx] = rd_ins_fill ? 3 : (rd_ins_int ? 1 : (rd_ins_rt ? 2 : 0));
        txq_rd_alloc_valid = 1;
        txq_rd_alloc_idx   = 6'(idx);
        txq_rd_alloc_port  = 3'(rd_port);
        txq_rd_alloc_int   = rd_ins_int;
      end
    end
    if (age_alloc_idx >= 0) begin
      txq_rd_alloc_valid = 1;
      txq_rd_alloc_idx   = 6'(age_alloc_idx);
      txq_rd_alloc_port  = 3'(age_alloc_port);
      txq_rd_alloc_int   = 1'b0;
      age_alloc_idx      = -1;
      age_alloc_port     = 0;
    end
    txq_wr_alloc_valid = 0;
    if (wr_inserted) begin
      int idx;
      idx = take_free_wq();
      check(idx >= 0, "write insert with a free queue entry");
      if (idx >= 0) begin
        wq_count++;
        txq_wr_alloc_valid = 1;
        txq_wr_alloc_idx   = 5'(idx);
        txq_wr_alloc_port  = 3'(wr_port);
      end
      // The queue takes a read entry for the write's RMW fill, never with a read insert
      if (wr_ins_rmw) begin
        check(!rd_inserted, "RMW fill allocated alone");
        idx = take_free_rq();
        check(idx >= 0, "RMW write insert with a free read entry");
        if (idx >= 0) begin
          rq_count++;
          rq_kind[idx] = 1;
          txq_rd_alloc_valid = 1;
          txq_rd_alloc_idx   = 6'(idx);
          txq_rd_alloc_port  = 3'd0;
          txq_rd_alloc_int   = 1'b1;
        end
      end
    end
    if (wr_alloc_idx >= 0) begin
      txq_wr_alloc_valid = 1;
      txq_wr_alloc_idx   = 5'(wr_alloc_idx);
      txq_wr_alloc_port  = 3'd0;
      wr_alloc_idx       = -1;
    end
    // Read releases: the column issue of one entry is reported a cycle later, with the end of a forward
    freed = int'(issue_pend);
    rel_fill = issue_pend && issue_kind == 3;
    rel_rt = int'(issue_pend && issue_kind == 2);
    if (fwd_busy && !fwd_new && !queues_hold && $urandom_range(0, 999) < rel_pct) begin
      fwd_busy = 0;
      freed++;
      rel_rt += int'(fwd_rt);
    end
    rq_count -= freed;
    txq_rd_rel_cnt = 2'(freed);
    issue_pend = 0;
    bnk_col_issue_valid = 0;
    bnk_col_issue_wr = 0;
    bnk_col_issue_idx = 6'($urandom());
    if (!queues_hold) begin
      int start;
      start = $urandom_range(0, RQ_N - 1);
      for (int k = 0; k < RQ_N && !issue_pend; k++) begin
        int e;
        e = (start + k) % RQ_N;
        if (rq_used[e] && !(txq_rd_alloc_valid && int'(txq_rd_alloc_idx) == e) &&
            $urandom_range(0, 999) < rel_pct) begin
          rq_used[e] = 0;
          issue_pend = 1;
          issue_kind = rq_kind[e];
          bnk_col_issue_valid = 1;
          bnk_col_issue_idx = 6'(e);
        end
      end
    end
    // A write issue stands on the same lines when no read issues
    if (!issue_pend && $urandom_range(0, 3) == 0) begin
      bnk_col_issue_valid = 1;
      bnk_col_issue_wr = 1;
      bnk_col_issue_idx = 6'($urandom_range(0, 3));
    end
    txq_rq_ecc_wait = '0;
    txq_rq_fill_due = '0;
    for (int e = 0; e < RQ_N; e++) begin
      txq_rq_ecc_wait[e] = rq_used[e] && ($urandom_range(0, 99) < wait_pct);
      txq_rq_fill_due[e] = rq_used[e] && ($urandom_range(0, 99) < wait_pct / 4);
    end
    freed = 0;
    if (!queues_hold) begin
      for (int e = 0; e < WQ_N && freed < 3; e++) begin
        if (wq_used[e] && !(txq_wr_alloc_valid && int'(txq_wr_alloc_idx) == e) && $urandom_range(
                0, 999
            ) < rel_pct) begin
          wq_used[e] = 0;
          freed++;
        end
      end
    end
    wq_count -= freed;
    txq_wr_rel_cnt   = 2'(freed);
    // A sub-word write at the write insert holds the read insert until it goes in
    txq_rd_ins_ready = ($urandom_range(0, 99) < ready_pct) && !(qos_wr_ins_valid && qos_wr_ins_rmw);
    // The queue holds a write for its line now and then, names the write it waits for, and never takes a
    // write that is held behind an earlier held write of its line
    txq_wr_ins_ready = ($urandom_range(0, 99) < ready_pct) && !qos_wr_ins_line_held;
    txq_wr_ins_held = qos_wr_ins_valid && !txq_wr_ins_ready && (($urandom_range(0, 99) < held_pct) || qos_wr_ins_line_held);
    txq_wr_ins_wait_valid = $urandom_range(0, 9) != 0;
    txq_wr_ins_wait_idx = 5'($urandom_range(0, 3));
    txq_wq_ready = $urandom() & $urandom();
    // Directed line: the queue holds writes of the line while dir_block is set and names entry 9
    if (dir_mode) begin
      bit on_line;
      on_line = qos_wr_ins_valid && qos_wr_ins_src != 2'd1 && qos_wr_ins_laddr == line_fixed;
      txq_wr_ins_ready = !(on_line && dir_block) && !qos_wr_ins_line_held;
      txq_wr_ins_held = qos_wr_ins_valid && !txq_wr_ins_ready;
      txq_wr_ins_wait_valid = dir_wait;
      txq_wr_ins_wait_idx = 5'd9;
      txq_wq_ready[9] = 1'b1;
      if (bnk_col_issue_wr) bnk_col_issue_idx = 6'd10;
    end
    if (hold_port >= 0) begin
      txq_wr_ins_ready = !(qos_wr_ins_valid && hold_line && int'(qos_wr_ins_port) == hold_port);
      txq_wr_ins_held = !txq_wr_ins_ready;
      txq_wr_ins_wait_valid = 1'b1;
      txq_wr_ins_wait_idx = 5'd9;
      txq_wq_ready[9] = 1'b1;
      if (bnk_col_issue_wr) bnk_col_issue_idx = 6'd10;
    end
  endtask

  // Run cycles with the model checking every output
  task automatic run(input int cycles);
    /*verilator no_inline_task*/
    logic [NPORT-1:0] rd_taken;
    logic [NPORT-1:0] wr_taken;
    bit rd_ins;
    bit wr_ins;
    int rd_port;
    int wr_port;
    bit ird_taken;
    bit iwr_taken;
    bit rd_ins_int;
    bit rd_ins_rt;
    bit wr_ins_rmw;
    bit rd_ins_fill;
    for (int c = 0; c < cycles; c++) begin
      #7;
      model_eval();
      compare_outputs();
      rd_taken = qos_rd_ready;
      wr_taken = qos_wr_ready;
      rd_ins   = qos_rd_ins_valid && txq_rd_ins_ready;
      wr_ins   = qos_wr_ins_valid && txq_wr_ins_ready;
      rd_port  = int'(qos_rd_ins_port);
      wr_port  = int'(qos_wr_ins_port);
      rd_ins_int = qos_rd_ins_kind != 2'd0;
      rd_ins_rt  = rd_ins && !rd_ins_int && m_rd_ins[65:64] == 2'(CLASS_RT);
      wr_ins_rmw = wr_ins && qos_wr_ins_rmw;
      rd_ins_fill = rd_ins && m_rd_ins_urgent;
      ird_taken = qos_ird_ready;
      iwr_taken = qos_iwr_ready;
      if (dir_mode && wr_ins && qos_wr_ins_laddr == line_fixed) begin
        line_order.push_back((qos_wr_ins_src == 2'd0) ? wr_port : -int'(qos_wr_ins_src));
      end
      if (ird_taken) ird_grants++;
      if (iwr_taken) iwr_grants++;
      if (ird_taken && !ecc_ird_rsv) check(m_rq_free > (csr_ecc_en ? m_keep_shared : 1), "scrub read took the ECC reserve");
      if (iwr_taken && !ecc_iwr_rsv) check(m_wq_free > 1, "scrub write took the ECC reserve");
      for (int p = 0; p < NPORT; p++) begin
        if (rd_taken[p]) rd_grants[p]++;
        if (wr_taken[p]) wr_grants[p]++;
        if (int'(csr_qos_max_rd[p*8+:8]) != 0) begin
          check(m_out[p] + int'(rd_taken[p]) <= int'(csr_qos_max_rd[p*8+:8]), $sformatf(
                "outstanding reads of port %0d within limit: %0d + %0d, limit %0d",
                p,
                m_out[p],
                rd_taken[p],
                csr_qos_max_rd[p*8+:8]
                ));
        end
        if (m_out[p] + int'(rd_taken[p]) > max_seen_out[p])
          max_seen_out[p] = m_out[p] + int'(rd_taken[p]);
      end
      if (rd_taken != 0 && csr_ecc_en) begin
        check(RQ_N - rq_count - int'(m_rd_ins_valid && !rd_ins) - int'(m_rd_park_valid) > m_keep_rt,
              "read entries left for ECC fills");
      end

      // With ECC on, from an empty queue, an ECC fill and a real-time read below four held never lack
      // an entry
      if (!csr_ecc_en) rt_armed = 1'b0;
      else if (m_rq_free == RQ_N) rt_armed = 1'b1;
      if (rt_armed) begin
        check(m_rq_free >= m_keep_shared, $sformatf("reserves not kept: %0d free, %0d fills and %0d real-time held",
                                                   m_rq_free, m_fill_held, m_rt_held));
        if (m_rt_held < RT_RSV) check(m_rq_free > m_keep_rt, "real-time read short of an entry");
        rt_short_checks++;
      end
      @(posedge clk);
      #1;
      cycle++;
      model_commit();
      env_update(rd_taken, wr_taken, rd_ins, rd_port, wr_ins, wr_port, ird_taken, iwr_taken,
                 rd_ins_int, rd_ins_rt, wr_ins_rmw, rd_ins_fill);
      #1;
      compare_ages();
    end
  endtask

  task automatic clear_counts();
    for (int p = 0; p < NPORT; p++) begin
      rd_grants[p] = 0;
      wr_grants[p] = 0;
      max_seen_out[p] = 0;
    end
  endtask

  task automatic set_port(input int p, input int cls, input int rate, input int depth,
                          input int max_rd, input int deadline);
    csr_qos_class[p*2+:2] = 2'(cls);
    csr_qos_rate[p*16+:16] = 16'(rate);
    csr_qos_depth[p*8+:8] = 8'(depth);
    csr_qos_max_rd[p*8+:8] = 8'(max_rd);
    csr_qos_deadline[p*12+:12] = 12'(deadline);
  endtask

  task automatic idle_ports();
    axi_rd_valid = '0;
    axi_wr_valid = '0;
  endtask

  function automatic bit any_hold();
    any_hold = m_ihold_valid;
    for (int q = 0; q < NPORT; q++) if (m_hold_valid[q]) any_hold = 1;
  endfunction

  // Drain the queues and outstanding reads between phases
  task automatic drain();
    int saved_req;
    int saved_int;
    saved_req = req_pct;
    saved_int = int_pct;
    req_pct   = 0;
    int_pct   = 0;
    idle_ports();
    queues_hold = 0;
    rel_pct = 500;
    done_pct = 50;
    ready_pct = 100;
    run(300);
    for (int k = 0; k < 20 && any_hold(); k++) run(100);
    check(!any_hold(), "held writes return in a drain");
    req_pct = saved_req;
    int_pct = saved_int;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    seq_running = 1'b0;
    axi_rd_valid = '0;
    axi_wr_valid = '0;
    axi_rd_done = '0;
    txq_rd_ins_ready = 1'b1;
    txq_wr_ins_ready = 1'b1;
    txq_rd_alloc_valid = 1'b0;
    txq_wr_alloc_valid = 1'b0;
    txq_rd_alloc_idx = '0;
    txq_wr_alloc_idx = '0;
    txq_rd_alloc_port = '0;
    txq_rd_alloc_int = 1'b0;
    txq_rq_fill_due = '0;
    txq_rq_ecc_wait = '0;
    ecc_ird_valid = 1'b0;
    ecc_iwr_valid = 1'b0;
    new_ird();
    new_iwr();
    txq_wr_alloc_port = '0;
    txq_rd_rel_cnt = '0;
    txq_wr_rel_cnt = '0;
    txq_fwd_valid = 1'b0;
    bnk_col_issue_valid = 1'b0;
    bnk_col_issue_wr = 1'b0;
    bnk_col_issue_idx = '0;
    issue_pend = 0;
    issue_kind = 0;
    fwd_busy = 0;
    fwd_new = 0;
    fwd_rt = 0;
    rel_rt = 0;
    rel_fill = 0;
    m_rt_held = 0;
    m_fill_held = 0;
    rt_armed = 1'b0;
    m_rmw_wait = 0;
    for (int p = 0; p < NPORT; p++) begin
      m_level[p] = 0;
      m_out[p] = 0;
      m_tok_ok[p] = 0;
      m_lim_ok[p] = 1;
      env_rd_pending[p] = 0;
    end
    for (int c = 0; c < 3; c++) begin
      m_rd_ptr[c] = 0;
      m_wr_ptr[c] = 0;
    end
    for (int p = 0; p < NPORT; p++) begin
      m_rd_wait[p] = 0;
      m_wr_wait[p] = 0;
      m_rd_aged[p] = 0;
      m_wr_aged[p] = 0;
    end
    m_rd_aptr = 0;
    m_wr_aptr = 0;
    m_rd_aturn = 0;
    m_wr_aturn = 0;
    m_rq_free = RQ_N;
    m_wq_free = WQ_N;
    m_rd_ins_valid = 0;
    m_wr_ins_valid = 0;
    m_rd_ins_urgent = 0;
    m_wr_ins_urgent = 0;
    m_rd_park_valid = 0;
    m_wr_park_valid = 0;
    m_held = 0;
    m_ins_held = 0;
    txq_wq_ready = '0;
    m_held_wait = 0;
    m_held_wait_valid = 0;
    m_from_hold = 0;
    m_wr_park_from = 0;
    m_ihold_valid = 0;
    m_ihold_retry = 0;
    m_ihold_wait = 0;
    m_ihold_data = '0;
    m_drain = 0;
    txq_wr_ins_held = 1'b0;
    txq_wr_ins_wait_valid = 1'b0;
    txq_wr_ins_wait_idx = '0;
    for (int q = 0; q < NPORT; q++) begin
      m_hold_valid[q] = 0;
      m_hold_retry[q] = 0;
      m_hold_wait[q] = 0;
      m_hold_data[q] = '0;
    end
    for (int e = 0; e < WQ_N; e++) m_wq_hold_aged[e] = 0;
    for (int e = 0; e < RQ_N; e++) begin
      m_rq_age[e]  = 0;
      m_rq_port[e] = 0;
      m_rq_aged[e] = 0;
      m_rq_int[e]  = 0;
      rq_kind[e]   = 0;
      m_port_due[e] = 0;
      rq_used[e]   = 0;
    end
    for (int e = 0; e < WQ_N; e++) begin
      m_wq_age[e]  = 0;
      m_wq_aged[e] = 0;
      wq_used[e]   = 0;
    end
    rq_count = 0;
    wq_count = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Phases
  task automatic phase_random(input int rounds, input bit allow_stall = 1, input int rt_port = -1);
    for (int r = 0; r < rounds; r++) begin
      for (int p = 0; p < NPORT; p++) begin
        int rate;
        rate = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(16, 300);
        set_port(p, $urandom_range(0, 3), rate, $urandom_range(1, 8), $urandom_range(0, 6),
                 $urandom_range(0, 60));
      end
      if (rt_port >= 0) csr_qos_class[rt_port*2+:2] = 2'(CLASS_RT);
      csr_age_limit = 12'($urandom_range(0, 300));
      req_pct = $urandom_range(30, 100);
      ready_pct = $urandom_range(40, 100);
      rel_pct = $urandom_range(20, 200);
      done_pct = $urandom_range(5, 60);
      fwd_pct = $urandom_range(0, 40);
      queues_hold = allow_stall && ($urandom_range(0, 3) == 0);
      seq_running = !allow_stall || ($urandom_range(0, 7) != 0);
      held_pct = $urandom_range(0, 40);
      // Every other round writes to a few lines only, so writes meet held writes of their line
      random_rounds++;
      line_pool = random_rounds[0] ? $urandom_range(1, 6) : 0;
      $display("tb_qos: random round, requests %0d%%, ready %0d%%, releases %0d per mille, queues held %0d, running %0d, writes held %0d%%, lines %0d",
               req_pct, ready_pct, rel_pct, queues_hold, seq_running, held_pct, line_pool);
      run(1500);
      seq_running = 1'b1;
      fwd_pct = 0;
      held_pct = 0;
      line_pool = 0;
      drain();
    end
    $display("tb_qos: random traffic against the model done, %0d forwards, %0d failed so far", forwards, n_fail);
    $display("tb_qos: %0d read and %0d write allocation cycles checked, %0d and %0d of them on entries whose earlier occupant was due or aged",
             fresh_rd_checks, fresh_wr_checks, fresh_rd_stale, fresh_wr_stale);
  endtask

  task automatic phase_fair();
    int total;
    // Five best-effort ports saturate an always-ready queue
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    req_pct = 100;
    ready_pct = 100;
    rel_pct = 1000;
    done_pct = 100;
    queues_hold = 0;
    idle_ports();
    clear_counts();
    for (int p = 0; p < NPORT; p++) if (p != 1 && p != 4 && p != 6) new_read(p);
    for (int p = 0; p < NPORT; p++) if (p != 1 && p != 4 && p != 6) new_write(p);
    for (int c = 0; c < 1000; c++) begin
      run(1);
      for (int p = 0; p < NPORT; p++) begin
        if (p == 1 || p == 4 || p == 6) begin
          axi_rd_valid[p] = 0;
          axi_wr_valid[p] = 0;
        end
      end
    end
    total = 0;
    for (int p = 0; p < NPORT; p++) total += rd_grants[p];
    for (int p = 0; p < NPORT; p++) begin
      if (p == 1 || p == 4 || p == 6) begin
        check(rd_grants[p] == 0, "idle port gets nothing");
      end else begin
        check(rd_grants[p] >= total / 5 - 1 && rd_grants[p] <= total / 5 + 1, $sformatf(
              "round-robin share of port %0d: %0d of %0d", p, rd_grants[p], total));
        check(wr_grants[p] >= 190, $sformatf("write share of port %0d: %0d", p, wr_grants[p]));
      end
    end
    check(total >= 990, "one read grant per cycle under saturation");
    $display("tb_qos: fairness done, %0d read grants", total);
    drain();
  endtask

  task automatic phase_priority();
    // Real-time port 5 is regulated to half the cycles, low-latency ports
    // 2 and 7 take the rest, best-effort port 0 starves
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    set_port(5, CLASS_RT, 128, 2, 0, 100);
    set_port(2, CLASS_LL, 0, 1, 0, 0);
    set_port(7, CLASS_LL, 0, 1, 0, 0);
    req_pct   = 100;
    ready_pct = 100;
    rel_pct   = 1000;
    done_pct  = 100;
    csr_age_limit = 12'd4095;
    idle_ports();
    clear_counts();
    foreach (rd_grants[p]) if (p == 0 || p == 2 || p == 5 || p == 7) new_read(p);
    for (int c = 0; c < 2000; c++) begin
      run(1);
      for (int p = 0; p < NPORT; p++)
      if (!(p == 0 || p == 2 || p == 5 || p == 7)) axi_rd_valid[p] = 0;
      axi_wr_valid = '0;
    end
    check(rd_grants[0] == 0, $sformatf("best-effort waits under higher classes before it ages: %0d",
                                       rd_grants[0]));
    check(rd_grants[5] >= 995 && rd_grants[5] <= 1003, $sformatf(
          "real-time share at rate 1/2: %0d", rd_grants[5]));
    check(rd_grants[2] + rd_grants[7] >= 1990 - rd_grants[5], "low-latency ports take the rest");
    check(rd_grants[2] - rd_grants[7] <= 1 && rd_grants[7] - rd_grants[2] <= 1,
          "low-latency round-robin");
    $display("tb_qos: priority done, RT %0d LL %0d/%0d BE %0d", rd_grants[5], rd_grants[2],
             rd_grants[7], rd_grants[0]);
    drain();
    csr_age_limit = 12'd256;
  endtask

  // Start an insert aging case from reset with every port idle and unregulated
  task automatic start_insert_age(input int age);
    reset_all();
    seq_running = 1'b1;
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    csr_age_limit = 12'(age);
    req_pct = 100;
    ready_pct = 100;
    rel_pct = 1000;
    done_pct = 100;
    fwd_pct = 0;
    queues_hold = 0;
    clear_counts();
  endtask

  // Run one cycle with only the read ports of the mask requesting, and return the read grant
  task automatic run_reads(input logic [NPORT-1:0] active, output int granted);
    int earlier[NPORT];
    for (int p = 0; p < NPORT; p++) if (!active[p]) axi_rd_valid[p] = 0;
    axi_wr_valid = '0;
    earlier = rd_grants;
    run(1);
    granted = -1;
    for (int p = 0; p < NPORT; p++) if (rd_grants[p] != earlier[p]) granted = p;
  endtask

  task automatic phase_insert_age_limits();
    int ages[3];
    int granted;
    ages = '{0, 1, 4095};
    foreach (ages[a]) begin
      int waited;
      // Low-latency port 2 takes every cycle, and best-effort port 6 makes one read
      start_insert_age(ages[a]);
      set_port(2, CLASS_LL, 0, 1, 0, 0);
      for (int c = 0; c < 10; c++) run_reads(8'b0000_0100, granted);
      new_read(6);
      waited = -1;
      for (int c = 0; c < ages[a] + 50 && waited < 0; c++) begin
        run_reads(8'b0100_0100, granted);
        if (granted == 6) waited = c;
      end
      check(waited == ages[a], $sformatf("AGE %0d: best-effort read taken after %0d cycles, expected %0d",
                                         ages[a], waited, ages[a]));
      $display("tb_qos: AGE %0d, the best-effort read waited %0d cycles under low-latency load", ages[a],
               waited);
      drain();
    end
  endtask

  task automatic phase_insert_age_retake();
    int granted;
    int last;
    int alternations;
    // A port taken by a class turn is not aged for its next request, so two saturating ports alternate
    start_insert_age(1);
    set_port(6, CLASS_LL, 0, 1, 0, 0);
    last = -1;
    alternations = 0;
    // The regulators restart empty, so the first take comes a cycle after reset
    for (int c = 0; c < 41; c++) begin
      run_reads(8'b0100_0010, granted);
      if (c > 0) check(granted >= 0, "a read taken in every cycle");
      if (last >= 0 && granted >= 0 && granted != last) alternations++;
      if (granted >= 0) last = granted;
    end
    check(alternations == 39 && rd_grants[1] == 20 && rd_grants[6] == 20, $sformatf(
          "AGE 1: low-latency port 6 and aged best-effort port 1 alternate, %0d changes, %0d and %0d takes",
          alternations, rd_grants[6], rd_grants[1]));
    $display("tb_qos: request after a take done, ports 6 and 1 took %0d and %0d reads", rd_grants[6],
             rd_grants[1]);
    drain();
  endtask

  task automatic phase_insert_age_rt(input int k, input int age);
    int granted;
    int takes;
    int worst;
    int aged_takes;
    logic [NPORT-1:0] rt_mask;
    logic [NPORT-1:0] rt_left;
    // Real-time ports 0 to k - 1 ask in one cycle while best-effort ports 4 to 7 are aged, and each
    // is taken within 2k takes
    start_insert_age(age);
    rt_mask = '0;
    for (int p = 0; p < k; p++) begin
      set_port(p, CLASS_RT, 0, 1, 0, 100);
      rt_mask[p] = 1'b1;
    end
    set_port(3, CLASS_LL, 0, 1, 0, 0);
    // Stall the insert register with one low-latency read, taken by a class turn
    ready_pct = 0;
    for (int c = 0; c < 4 && rd_grants[3] == 0; c++) run_reads(8'b0000_1000, granted);
    check(rd_grants[3] == 1, "stalling read taken");
    for (int c = 0; c < age + 2; c++) run_reads(8'b1111_0000, granted);
    check(rd_grants[4] + rd_grants[5] + rd_grants[6] + rd_grants[7] == 0, "no take while the insert stalls");
    for (int p = 0; p < k; p++) new_read(p);
    ready_pct = 100;
    run_reads(rt_mask | 8'b1111_0000, granted);
    takes = 0;
    worst = 0;
    aged_takes = 0;
    rt_left = rt_mask;
    for (int c = 0; c < 40 && rt_left != 0; c++) begin
      run_reads(rt_left | 8'b1111_0000, granted);
      if (granted >= 0) begin
        takes++;
        if (rt_mask[granted]) begin
          rt_left[granted] = 1'b0;
          worst = takes;
        end else begin
          aged_takes++;
        end
      end
    end
    check(rt_left == 0 && worst <= 2 * k, $sformatf(
          "AGE %0d, %0d real-time ports: last real-time read at take %0d, bound %0d", age, k, worst, 2 * k));
    if (age > 0) begin
      check(aged_takes == k - 1 + int'(worst == 2 * k), $sformatf(
            "aged best-effort ports take every other turn: %0d of %0d takes", aged_takes, takes));
    end
    $display("tb_qos: AGE %0d, %0d real-time ports with aged ports, last real-time take %0d of bound %0d", age,
             k, worst, 2 * k);
    drain();
  endtask

  task automatic phase_rt_reserve_off();
    int granted;
    // With ECC off, other reads leave only what the real-time reserve of 4 still lacks
    for (int held = 2; held <= 4; held += 2) begin
      start_insert_age(4095);
      set_port(0, CLASS_RT, 0, 1, 0, 100);
      queues_hold = 1;
      for (int c = 0; c < 20 && rd_grants[0] < held; c++) run_reads(8'b0000_0001, granted);
      for (int c = 0; c < 200; c++) run_reads(8'b0010_0000, granted);
      check(rd_grants[0] == held && rd_grants[5] == RQ_N - RT_RSV, $sformatf(
            "real-time reads hold %0d: best-effort port took %0d entries, expected %0d", held, rd_grants[5],
            RQ_N - RT_RSV));
      // The real-time port still finds what its reserve lacks
      for (int c = 0; c < 20; c++) run_reads(8'b0000_0001, granted);
      check(rd_grants[0] == RT_RSV && rq_count == RQ_N, $sformatf(
            "real-time reads take the rest of their reserve: %0d held, %0d entries used", rd_grants[0],
            rq_count));
      $display("tb_qos: ECC off, %0d real-time reads held, best-effort port took %0d entries", held,
               rd_grants[5]);
      queues_hold = 0;
      drain();
    end
  endtask

  task automatic phase_rates();
    int rates  [4];
    int depths [4];
    int window;
    rates  = '{32, 77, 100, 40};
    depths = '{4, 1, 8, 2};
    window = 4000;
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    for (int k = 0; k < 4; k++)
      set_port(k * 2 + 1, k == 3 ? CLASS_RT : CLASS_BE, rates[k], depths[k], 0, 0);
    req_pct   = 100;
    ready_pct = 100;
    rel_pct   = 1000;
    done_pct  = 100;
    idle_ports();
    // Let the buckets fill, then measure
    run(2000);
    clear_counts();
    for (int p = 1; p < NPORT; p += 2) begin
      new_read(p);
      new_write(p);
      axi_rd_valid[p] = 1;
      axi_wr_valid[p] = 1;
    end
    for (int c = 0; c < window; c++) begin
      run(1);
      for (int p = 0; p < NPORT; p += 2) begin
        axi_rd_valid[p] = 0;
        axi_wr_valid[p] = 0;
      end
      for (int p = 1; p < NPORT; p += 2) begin
        axi_rd_valid[p] = 1;
        axi_wr_valid[p] = 1;
      end
    end
    for (int k = 0; k < 4; k++) begin
      int got;
      int expect_n;
      got = rd_grants[k*2+1] + wr_grants[k*2+1];
      // A bucket of two tokens or less is emptied by a read and a write together and overflows
      // while it refills, so the port gets both every whole number of cycles
      if (depths[k] <= 2) expect_n = 2 * (window / ((512 + rates[k] - 1) / rates[k]));
      else expect_n = (window * rates[k]) / 256;
      // A full bucket of two tokens also overflows in a cycle in which another port wins the
      // arbiter, so such a port is allowed 3% below the figure
      check(got >= expect_n - 1 - ((depths[k] <= 2) ? expect_n / 32 : 0) &&
                got <= expect_n + depths[k] + 2, $sformatf(
            "regulated port %0d: %0d accesses in %0d cycles, rate allows %0d",
            k * 2 + 1,
            got,
            window,
            expect_n
            ));
      $display("tb_qos: rate %0d/256 depth %0d gave %0d accesses, expected %0d", rates[k],
               depths[k], got, expect_n);
    end
    drain();
  endtask

  // Bucket floor: a read and a write granted together on the last tokens never take the level
  // below zero, and the grants of a saturating port stay within the stated tolerance
  task automatic phase_bucket_floor();
    int rates [3];
    int depths[3];
    int window;
    int lowest;
    int both;
    rates  = '{90, 200, 60};
    depths = '{1, 3, 6};
    window = 3000;
    $display("tb_qos: bucket floor phase");
    for (int k = 0; k < 3; k++) begin
      int p;
      int d;
      int got;
      int cap_tokens;
      p = 2 * k;
      for (int q = 0; q < NPORT; q++) set_port(q, CLASS_BE, 0, 1, 0, 0);
      set_port(p, CLASS_LL, rates[k], depths[k], 0, 0);
      req_pct   = 100;
      ready_pct = 100;
      rel_pct   = 1000;
      done_pct  = 100;
      idle_ports();
      run(400);
      clear_counts();
      lowest = 1 << 30;
      both = 0;
      for (int c = 0; c < window; c++) begin
        for (int q = 0; q < NPORT; q++) begin
          axi_rd_valid[q] = (q == p);
          axi_wr_valid[q] = (q == p);
        end
        run(1);
        if (qos_rd_ready[p] && qos_wr_ready[p]) both++;
        if (int'($signed(bucket_level[p])) < lowest) lowest = int'($signed(bucket_level[p]));
      end
      idle_ports();
      got = rd_grants[p] + wr_grants[p];
      d = depths[k] < 2 ? 2 : depths[k];
      cap_tokens = d;
      check(lowest >= 0, $sformatf("port %0d bucket level never below zero (lowest %0d)", p, lowest));
      check(both > 0, $sformatf("port %0d took a read and a write in one cycle", p));
      check(got <= cap_tokens + (window * rates[k] + 255) / 256, $sformatf(
            "port %0d: %0d grants in %0d cycles, at most %0d allowed", p, got, window,
            cap_tokens + (window * rates[k] + 255) / 256));
      if (depths[k] >= 3 && rates[k] < 128)
        check(got >= (window * rates[k]) / 256 - cap_tokens, $sformatf(
              "port %0d: %0d grants in %0d cycles, at least %0d owed", p, got, window,
              (window * rates[k]) / 256 - cap_tokens));
      $display("tb_qos: rate %0d/256 depth %0d: %0d grants (%0d cycles with both), lowest level %0d",
               rates[k], depths[k], got, both, lowest);
      drain();
    end
  endtask

  task automatic phase_limit();
    // Port 3 may have three reads outstanding, completions are slow
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    set_port(3, CLASS_LL, 0, 1, 3, 0);
    req_pct   = 100;
    ready_pct = 100;
    rel_pct   = 1000;
    done_pct  = 3;
    idle_ports();
    clear_counts();
    new_read(3);
    for (int c = 0; c < 2000; c++) begin
      run(1);
      axi_wr_valid = '0;
      for (int p = 0; p < NPORT; p++) if (p != 3) axi_rd_valid[p] = 0;
    end
    check(max_seen_out[3] == 3, $sformatf("outstanding limit reached exactly: %0d", max_seen_out[3]
          ));
    check(rd_grants[3] > 20, "limited port keeps going as reads complete");
    $display("tb_qos: outstanding limit done, %0d grants", rd_grants[3]);
    drain();
  endtask

  task automatic phase_credits();
    // The queues never release: best-effort reads stop with the real-time
    // reserve left, real-time reads then use it, writes fill all 32
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    req_pct = 100;
    ready_pct = 100;
    done_pct = 100;
    queues_hold = 1;
    idle_ports();
    clear_counts();
    new_read(0);
    new_read(1);
    new_write(0);
    for (int c = 0; c < 200; c++) begin
      run(1);
      for (int p = 2; p < NPORT; p++) begin
        axi_rd_valid[p] = 0;
        axi_wr_valid[p] = 0;
      end
      axi_wr_valid[1] = 0;
    end
    check(rd_grants[0] + rd_grants[1] == RQ_N - RT_RSV, $sformatf(
          "best-effort reads stop at %0d", rd_grants[0] + rd_grants[1]));
    check(wr_grants[0] == WQ_N, $sformatf("writes stop at %0d", wr_grants[0]));
    set_port(6, CLASS_RT, 0, 1, 0, 0);
    new_read(6);
    axi_rd_valid[6] = 1;
    for (int c = 0; c < 100; c++) begin
      run(1);
      for (int p = 2; p < NPORT; p++) if (p != 6) axi_rd_valid[p] = 0;
      axi_wr_valid = '0;
    end
    check(rd_grants[6] == RT_RSV, $sformatf("real-time reads use the reserve: %0d", rd_grants[6]));
    check(rq_count == RQ_N, "read queue full");
    $display("tb_qos: credits done");
    queues_hold = 0;
    drain();
  endtask

  task automatic phase_ecc_credits();
    int fills;
    // ECC on, queues never release: best-effort reads stop above both reserves, real-time reads
    // above the internal one, scrub reads and writes above the last entry, ECC fills take it.
    // Writes cover whole words here, so no RMW fill takes a read entry.
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    csr_ecc_en = 1'b1;
    wr_whole_words = 1'b1;
    req_pct = 100;
    ready_pct = 100;
    done_pct = 100;
    queues_hold = 1;
    idle_ports();
    clear_counts();
    new_read(0);
    new_write(0);
    for (int c = 0; c < 200; c++) begin
      run(1);
      for (int p = 1; p < NPORT; p++) begin
        axi_rd_valid[p] = 0;
        axi_wr_valid[p] = 0;
      end
    end
    check(rd_grants[0] == RQ_N - RT_RSV - FILL_RSV, $sformatf("ECC on: best-effort reads stop at %0d",
                                                            rd_grants[0]));
    check(wr_grants[0] == WQ_N - WQ_INT_RSV, $sformatf("ECC on: port writes stop at %0d", wr_grants[0]));
    // A scrub read short of entries waits, and real-time reads pass it
    set_port(6, CLASS_RT, 0, 1, 0, 0);
    new_read(6);
    new_ird();
    ecc_ird_valid = 1'b1;
    ecc_ird_rsv = 1'b0;
    ird_grants = 0;
    for (int c = 0; c < 60; c++) begin
      run(1);
      for (int p = 0; p < NPORT; p++) if (p != 6) axi_rd_valid[p] = 0;
      axi_wr_valid = '0;
    end
    check(rd_grants[6] == RT_RSV && ird_grants == 0,
          $sformatf("ECC on: real-time reads use their reserve past a waiting scrub read: %0d reads, %0d scrub",
                    rd_grants[6], ird_grants));
    ecc_ird_valid = 1'b0;

    // Scrub reads leave the internal reserve to ECC fills, scrub writes stop one short, then ECC fills
    // and write-backs take the last entries
    idle_ports();
    int_pct = 100;
    ird_grants = 0;
    iwr_grants = 0;
    fills = 0;
    for (int c = 0; c < 60; c++) begin
      ecc_ird_rsv = 1'b0;
      ecc_iwr_rsv = 1'b0;
      ecc_iwr_src = 2'd2;
      run(1);
      idle_ports();
    end
    check(ird_grants == 0 && iwr_grants == WQ_INT_RSV - 1,
          $sformatf("ECC on: scrub traffic stops at the reserves (%0d reads, %0d writes)", ird_grants,
                    iwr_grants));
    for (int c = 0; c < 20; c++) begin
      ecc_ird_rsv = 1'b1;
      ecc_iwr_rsv = 1'b1;
      ecc_iwr_src = 2'd1;
      run(1);
      idle_ports();
    end
    check(ird_grants == FILL_RSV && iwr_grants == WQ_INT_RSV && rq_count == RQ_N && wq_count == WQ_N,
          $sformatf("ECC on: fills and write-backs take the last entries (%0d reads, %0d writes, %0d and %0d used)",
                    ird_grants, iwr_grants, rq_count, wq_count));
    int_pct = 0;
    ecc_ird_valid = 1'b0;
    ecc_iwr_valid = 1'b0;
    queues_hold = 0;
    drain();
    wr_whole_words = 1'b0;
    $display("tb_qos: ECC reserves done");
  endtask

  // ECC on, queues never release: ECC fills leave the real-time reserve, and real-time reads then
  // take the last entries, including the one kept for fills once a fill holds an entry
  task automatic phase_ecc_fill_reserve();
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    csr_ecc_en = 1'b1;
    req_pct = 100;
    ready_pct = 100;
    done_pct = 100;
    queues_hold = 1;
    idle_ports();
    clear_counts();
    new_read(0);
    for (int c = 0; c < 200; c++) begin
      run(1);
      for (int p = 1; p < NPORT; p++) axi_rd_valid[p] = 0;
      axi_wr_valid = '0;
    end
    check(rd_grants[0] == RQ_N - RT_RSV - FILL_RSV, $sformatf("ECC on: best-effort reads stop at %0d",
                                                            rd_grants[0]));
    idle_ports();
    int_pct = 100;
    ird_grants = 0;
    for (int c = 0; c < 40; c++) begin
      ecc_ird_rsv = 1'b1;
      run(1);
      idle_ports();
    end
    check(ird_grants == FILL_RSV, $sformatf("ECC on: ECC fills stop at the real-time reserve (%0d)", ird_grants));
    int_pct = 0;
    ecc_ird_valid = 1'b0;
    set_port(6, CLASS_RT, 0, 1, 0, 0);
    new_read(6);
    for (int c = 0; c < 60; c++) begin
      run(1);
      for (int p = 0; p < NPORT; p++) if (p != 6) axi_rd_valid[p] = 0;
      axi_wr_valid = '0;
    end
    check(rd_grants[6] == RT_RSV && rq_count == RQ_N,
          $sformatf("ECC on: real-time reads take their reserve after the fills (%0d reads, %0d used)",
                    rd_grants[6], rq_count));
    queues_hold = 0;
    drain();
    csr_ecc_en = 1'b0;
    $display("tb_qos: ECC fill reserve done");
  endtask

  // Reset into the held-write cases, every port best-effort and requesting
  task automatic start_held_case();
    reset_all();
    seq_running = 1'b1;
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    req_pct = 100;
    ready_pct = 100;
    rel_pct = 300;
    done_pct = 100;
    queues_hold = 0;
  endtask

  // A write held for its line leaves the insert register for its port's hold. The other ports'
  // writes go on, the held port gets nothing new, and the held write returns after its awaited WR.
  task automatic phase_hold();
    int others;
    int own;
    bit seen_held;
    bit back;
    logic [132:0] held_data;
    start_held_case();
    hold_port = 3;
    hold_line = 1'b1;
    others = 0;
    own = 0;
    seen_held = 0;
    for (int c = 0; c < 400; c++) begin
      run(1);
      // The aged mark follows the hold by a cycle
      if (seen_held) begin
        for (int p = 0; p < NPORT; p++) begin
          if (qos_wr_ready[p] && p != 3) others++;
          if (qos_wr_ready[p] && p == 3) own++;
        end
        check(qos_wr_drain, "writes drained while a write is held");
        check(qos_wq_aged[9], "awaited write scheduled as aged");
      end
      if (m_hold_valid[3] && !seen_held) begin
        seen_held = 1;
        held_data = m_hold_data[3];
      end
    end
    check(seen_held, "port write moved to its hold");
    check(others > 150, $sformatf("other ports' writes granted while a write is held: %0d", others));
    check(own == 0, "held port gets no new write");
    // Issue the awaited write, then the held write enters first of its port
    hold_line = 1'b0;
    back = 0;
    for (int c = 0; c < 40 && !back; c++) begin
      if (c == 2) begin
        bnk_col_issue_valid = 1'b1;
        bnk_col_issue_wr = 1'b1;
        bnk_col_issue_idx = 6'd9;
      end
      run(1);
      if (qos_wr_ins_valid && qos_wr_ins_port == 3) begin
        back = 1;
        check({qos_wr_ins_src, qos_wr_ins_rmw, qos_wr_ins_class, qos_wr_ins_laddr, qos_wr_ins_rank, qos_wr_ins_bank,
               qos_wr_ins_row, qos_wr_ins_col, qos_wr_ins_wbl, qos_wr_ins_mask} == held_data,
              "held write returns with its fields");
      end
    end
    check(back, "held write returns after its awaited write issued");
    hold_port = -1;
    $display("tb_qos: write hold done, %0d writes of other ports granted while port 3 was held", others);
    drain();
  endtask

  function automatic bit ecc_random_seen();
    return hold_moves > 20 && hold_retries > 20 && line_moves > 5 && ihold_moves > 5 && rmw_grants > 20 &&
        rd_parks > 10 && wr_parks > 10 && inherit_cycles > 50;
  endfunction

  task automatic phase_ecc_random(input int rounds);
    csr_ecc_en = 1'b1;
    for (int r = 0; r < rounds; r++) begin
      int_pct = $urandom_range(5, 80);
      wait_pct = $urandom_range(0, 60);
      // Keep the queues moving in every round but one, so RMW writes and parks are seen on every seed, and
      // keep one real-time port, so late reads wait for check bytes
      phase_random(1, r == 2, r);
      $display("tb_qos: ECC on round %0d, %0d RMW writes so far", r, rmw_grants);
    end
    // Add rounds until every case below has been seen, because the seed alone does not promise them
    for (int r = rounds; r < rounds + 4 && !ecc_random_seen(); r++) begin
      int_pct  = $urandom_range(5, 80);
      wait_pct = $urandom_range(0, 60);
      phase_random(1, 1'b0, r % NPORT);
      $display("tb_qos: ECC on round %0d, added for the cases not yet seen", r);
    end
    int_pct = 0;
    wait_pct = 0;
    drain();
    csr_ecc_en = 1'b0;
    $display("tb_qos: ECC on random traffic done, %0d internal reads and %0d writes granted, %0d RMW writes",
             ird_grants, iwr_grants, rmw_grants);
    $display("tb_qos: %0d held reads and %0d held writes parked for a fill or write-back", rd_parks, wr_parks);
    $display("tb_qos: %0d writes moved to a port hold, %0d returned, %0d of them held behind a held write of their line",
             hold_moves, hold_retries, line_moves);
    $display("tb_qos: %0d scrub or init writes moved to the internal hold", ihold_moves);
    check(hold_moves > 20 && hold_retries > 20, "writes held per port and returned");
    check(line_moves > 5 && ihold_moves > 5, "writes held behind held writes of their line, and internal holds");
    check(rmw_grants > 20, "RMW writes granted");
    check(rd_parks > 10 && wr_parks > 10, "held requests parked for fills and write-backs");
    check(inherit_cycles > 50, $sformatf("late reads waiting for check bytes seen in %0d entry cycles",
                                         inherit_cycles));
    $display("tb_qos: real-time entry check ran in %0d cycles", rt_short_checks);
    check(rt_short_checks > 1000, "real-time entry check exercised");
  endtask

  task automatic phase_deadline();
    int due_cycle;
    int aged_cycle;
    int start;
    // One real-time read, deadline 37, age limit 90
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    set_port(4, CLASS_RT, 0, 1, 0, 37);
    csr_age_limit = 12'd90;
    req_pct = 0;
    rel_pct = 0;
    queues_hold = 1;
    idle_ports();
    run(5);
    new_read(4);
    axi_rd_valid[4] = 1;
    due_cycle = -1;
    aged_cycle = -1;
    start = -1;
    for (int c = 0; c < 200; c++) begin
      run(1);
      if (start < 0 && txq_rd_alloc_valid) start = cycle;
      if (start >= 0) begin
        if (due_cycle < 0 && qos_rq_due[txq_rd_alloc_idx]) due_cycle = cycle;
        if (aged_cycle < 0 && qos_rq_aged[txq_rd_alloc_idx]) aged_cycle = cycle;
      end
    end
    // The entry is 0 cycles old in the cycle after its allocation
    check(due_cycle - start == 1 + 37, $sformatf("due after %0d cycles", due_cycle - start));
    check(aged_cycle - start == 1 + 90, $sformatf("aged after %0d cycles", aged_cycle - start));
    $display("tb_qos: deadline done, due %0d aged %0d cycles after allocation", due_cycle - start,
             aged_cycle - start);
    queues_hold = 0;
    drain();
  endtask

  // A read entry whose real-time read was due and aged is allocated again, first to a low-latency read,
  // then to a real-time read. In each allocation cycle the entry shows none of its previous occupant's
  // flags, and the new real-time read becomes due as in the deadline phase. A write entry past the age
  // limit does the same.
  task automatic phase_alloc_flags();
    localparam int RD_ENTRY = 17;
    localparam int WR_ENTRY = 21;
    localparam int RT_PORT = 4;
    localparam int LL_PORT = 2;
    localparam int DEADLINE = 5;
    localparam int AGE_LIMIT = 20;
    int start;
    int due_cycle;
    int stale;
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    set_port(RT_PORT, CLASS_RT, 0, 1, 0, DEADLINE);
    set_port(LL_PORT, CLASS_LL, 0, 1, 0, 0);
    csr_age_limit = 12'(AGE_LIMIT);
    req_pct = 0;
    rel_pct = 0;
    queues_hold = 1;
    idle_ports();
    run(5);
    stale = fresh_rd_stale + fresh_wr_stale;

    // Let the first occupants pass the deadline and the age limit
    age_alloc_idx = RD_ENTRY;
    age_alloc_port = RT_PORT;
    wr_alloc_idx = WR_ENTRY;
    run(1);
    run(2 * AGE_LIMIT);
    check(qos_rq_due[RD_ENTRY] && qos_rq_late[RD_ENTRY] && qos_rq_aged[RD_ENTRY] && qos_wq_aged[WR_ENTRY],
          "first occupants due and aged");

    // Allocate both entries again, the read entry to a low-latency read
    run(AGE_LIMIT);
    age_alloc_idx = RD_ENTRY;
    age_alloc_port = LL_PORT;
    wr_alloc_idx = WR_ENTRY;
    run(1);
    check(txq_rd_alloc_valid && txq_wr_alloc_valid, "directed allocations in this cycle");
    check(!qos_rq_due[RD_ENTRY] && !qos_rq_late[RD_ENTRY] && !qos_rq_aged[RD_ENTRY] && qos_rq_age[RD_ENTRY*8+:8] == 0,
          $sformatf("low-latency read in its allocation cycle: due %b late %b aged %b view %0d",
                    qos_rq_due[RD_ENTRY], qos_rq_late[RD_ENTRY], qos_rq_aged[RD_ENTRY], qos_rq_age[RD_ENTRY*8+:8]));
    check(!qos_wq_aged[WR_ENTRY] && qos_wq_age[WR_ENTRY*8+:8] == 0, $sformatf(
          "write in its allocation cycle: aged %b view %0d", qos_wq_aged[WR_ENTRY], qos_wq_age[WR_ENTRY*8+:8]));
    run(2 * AGE_LIMIT);
    check(!qos_rq_due[RD_ENTRY] && !qos_rq_late[RD_ENTRY] && qos_rq_aged[RD_ENTRY], "low-latency read aged and never due");

    // Allocate the read entry to a real-time read, due one cycle later than its deadline from here
    age_alloc_idx = RD_ENTRY;
    age_alloc_port = RT_PORT;
    run(1);
    start = cycle;
    due_cycle = -1;
    check(!qos_rq_due[RD_ENTRY] && !qos_rq_late[RD_ENTRY] && !qos_rq_aged[RD_ENTRY] && qos_rq_age[RD_ENTRY*8+:8] == 0,
          $sformatf("real-time read in its allocation cycle: due %b late %b aged %b view %0d",
                    qos_rq_due[RD_ENTRY], qos_rq_late[RD_ENTRY], qos_rq_aged[RD_ENTRY], qos_rq_age[RD_ENTRY*8+:8]));
    for (int c = 0; c < 4 * DEADLINE && due_cycle < 0; c++) begin
      run(1);
      if (qos_rq_due[RD_ENTRY]) due_cycle = cycle;
    end
    check(due_cycle - start == 1 + DEADLINE, $sformatf("new real-time read due after %0d cycles", due_cycle - start));
    check(fresh_rd_stale + fresh_wr_stale - stale >= 3, "allocations on entries whose earlier occupant was due or aged");
    $display("tb_qos: allocation flags done, new real-time read due %0d cycles after its allocation",
             due_cycle - start);
    queues_hold = 0;
    drain();
  endtask

  task automatic phase_age_order();
    localparam int OLD = 63;
    localparam int NEWER = 5;
    localparam int GAP = 128;
    localparam int WAIT_CYCLES = 5000;
    localparam int COUNT_TOP = 4095;
    int checks;
    int late_checks;
    logic [9:0] old_key;
    logic [9:0] new_key;
    // One best-effort read in the top entry, then newer ones below it, one view step apart
    for (int p = 0; p < NPORT; p++) set_port(p, CLASS_BE, 0, 1, 0, 0);
    csr_age_limit = 12'd256;
    req_pct = 0;
    rel_pct = 0;
    idle_ports();
    run(5);
    age_alloc_idx = OLD;
    run(1);
    for (int k = 0; k < NEWER; k++) begin
      run(GAP - 1);
      age_alloc_idx = k;
      run(1);
    end

    // Check the older entry's key against every newer aged entry until the newest has waited past 4,095 cycles
    checks = 0;
    late_checks = 0;
    for (int c = 0; c < WAIT_CYCLES; c++) begin
      run(1);
      old_key = {qos_rq_due[OLD], qos_rq_aged[OLD], qos_rq_age[OLD*8+:8]};
      for (int k = 0; k < NEWER; k++) begin
        if (qos_rq_aged[k]) begin
          new_key = {qos_rq_due[k], qos_rq_aged[k], qos_rq_age[k*8+:8]};
          if (old_key <= new_key) begin
            check(0, $sformatf("aged entry %0d key %h at age %0d not ahead of newer aged entry %0d key %h at age %0d",
                               OLD, old_key, m_rq_age[OLD], k, new_key, m_rq_age[k]));
            c = WAIT_CYCLES;
            break;
          end
          checks++;
          if (m_rq_age[k] > COUNT_TOP) late_checks++;
        end
      end
    end
    check(checks > 0, "older aged entry compared with newer aged entries");
    check(late_checks > 0, "older aged entry compared with newer entries waiting past 4,095 cycles");
    $display("tb_qos: age order done, %0d key compares, %0d past 4,095 cycles", checks, late_checks);

    // Wait until the older entry's count saturates, with the views compared against the model every cycle
    while (m_rq_age[OLD] < AGE_MAX) run(1);
    run(GAP);
    check(int'(qos_rq_age[OLD*8+:8]) == model_view(AGE_MAX) && qos_rq_aged[OLD], $sformatf(
          "saturated entry %0d view %0d, model %0d", OLD, qos_rq_age[OLD*8+:8], model_view(AGE_MAX)));
    $display("tb_qos: entry %0d saturated at %0d cycles, view %0d", OLD, AGE_MAX, qos_rq_age[OLD*8+:8]);
    drain();
  endtask

  task automatic phase_reset();
    // Reset in mid-traffic, then requests present in the first cycle after it
    for (int p = 0; p < NPORT; p++)
      set_port(p, $urandom_range(0, 2), $urandom_range(0, 1) * 90, 3, 4, 20);
    req_pct = 100;
    ready_pct = 70;
    rel_pct = 100;
    done_pct = 30;
    queues_hold = 0;
    run(500);
    reset_all();

    // Check the entry ages in the first cycle after reset, before any clock edge
    compare_ages();
    seq_running = 1'b1;
    for (int p = 0; p < NPORT; p++) begin
      new_read(p);
      new_write(p);
    end
    // Regulator state restarts empty, so the first offer is one cycle later
    run(2);
    check(qos_rd_ins_valid && qos_wr_ins_valid, "requests taken right after reset");
    run(500);
    $display("tb_qos: reset in mid-traffic done");
    drain();
  endtask

  // Issue entry 9, the write that the directed line waits for, in the coming cycle. The queue skips
  // an issuing entry, so only the line hold of the arbiter can stop a write of the line now.
  task automatic issue_awaited();
    bnk_col_issue_valid = 1'b1;
    bnk_col_issue_wr = 1'b1;
    bnk_col_issue_idx = 6'd9;
    dir_block = 1'b0;
    dir_wait = 1'b0;
    txq_wr_ins_ready = !qos_wr_ins_line_held;
    txq_wr_ins_held = qos_wr_ins_valid && !txq_wr_ins_ready;
    txq_wr_ins_wait_valid = 1'b0;
  endtask

  task automatic start_line(input logic [NPORT-1:0] ports, input logic [NPORT-1:0] quiet);
    start_held_case();
    line_fixed = 28'h0abcde5;
    line_ports = ports;
    wr_quiet = quiet;
    line_order.delete();
    dir_mode = 1'b1;
    dir_block = 1'b1;
    dir_wait = 1'b1;
    for (int c = 0; c < 100 && !m_hold_valid[3]; c++) run(1);
    check(m_hold_valid[3], "port 3 write of the line held for entry 9");
    line_ports[3] = 1'b0;
  endtask

  task automatic end_line();
    dir_mode = 1'b0;
    dir_block = 1'b0;
    dir_wait = 1'b0;
    line_ports = '0;
    wr_quiet = '0;
    drain();
  endtask

  // A write of the line that reaches the insert in the cycle of the awaited WR goes in after the
  // held write of its port 3
  task automatic phase_line_wr_cycle();
    int grants;
    start_line(8'b0010_1000, 8'b0010_0000);
    wr_quiet[5] = 1'b0;
    grants = wr_grants[5];
    for (int c = 0; c < 100 && wr_grants[5] == grants; c++) run(1);
    wr_quiet[5] = 1'b1;
    check(qos_wr_ins_valid && qos_wr_ins_port == 5, "port 5 write of the line at the insert");
    issue_awaited();
    for (int c = 0; c < 100 && line_order.size() < 2; c++) run(1);
    check(line_order.size() == 2 && line_order[0] == 3 && line_order[1] == 5, $sformatf(
          "writes of the line go in in arrival order after the awaited WR: %p", line_order));
    $display("tb_qos: write of the line in the cycle of the awaited WR done, order %p", line_order);
    end_line();
  endtask

  // Port 3 holds a write of the line for entry 9. No read of the line waits any more, so the queue
  // would take writes of the line, but those of ports 5 and 6 are held behind port 3 and go in after
  // it, in the order in which they came.
  task automatic phase_line_chain();
    int first[$];
    int grants5;
    int grants6;
    start_line(8'b0110_1000, 8'b0110_0000);
    dir_block = 1'b0;
    wr_quiet[6:5] = 2'b00;
    grants5 = wr_grants[5];
    grants6 = wr_grants[6];
    for (int c = 0; c < 60; c++) begin
      run(1);
      if (wr_grants[5] != grants5 && !wr_quiet[5]) begin
        wr_quiet[5] = 1'b1;
        first.push_back(5);
      end
      if (wr_grants[6] != grants6 && !wr_quiet[6]) begin
        wr_quiet[6] = 1'b1;
        first.push_back(6);
      end
    end
    check(first.size() == 2, "ports 5 and 6 granted a write of the line");
    check(line_order.size() == 0, $sformatf("no write of the line goes in ahead of the held one: %p", line_order));
    check(m_hold_valid[5] && m_hold_valid[6] && qos_wr_hold_busy, "writes of the line held behind port 3");
    issue_awaited();
    for (int c = 0; c < 100 && line_order.size() < 3; c++) run(1);
    check(line_order.size() == 3 && line_order[0] == 3 && line_order[1] == first[0] && line_order[2] == first[1],
          $sformatf("held chain goes in in arrival order: %p, arrivals 3 then %p", line_order, first));
    $display("tb_qos: chain of three ports on one line done, order %p", line_order);
    end_line();
  endtask

  // A held scrub write moves to the internal hold, so port writes go on and no new scrub or init
  // write is granted. It returns after its awaited WR, ahead of the port writes.
  task automatic phase_internal_hold();
    int port_writes;
    int scrubs;
    start_held_case();
    csr_ecc_en = 1'b1;
    wr_whole_words = 1'b1;
    line_fixed = 28'h0abcde5;
    line_order.delete();
    dir_mode = 1'b1;
    dir_block = 1'b1;
    dir_wait = 1'b1;
    iwr_manual = 1'b1;
    ecc_iwr_valid = 1'b1;
    ecc_iwr_rsv = 1'b0;
    ecc_iwr_src = 2'd2;
    ecc_iwr_class = 2'd0;
    map_iwr_laddr = line_fixed;
    scrubs = iwr_grants;
    for (int c = 0; c < 40 && iwr_grants == scrubs; c++) run(1);
    check(iwr_grants == scrubs + 1, "scrub write of the line granted");
    // Offer a second scrub write, of another line, at once
    ecc_iwr_valid = 1'b1;
    map_iwr_laddr = line_fixed + 28'd1;
    scrubs = iwr_grants;
    run(20);
    clear_counts();
    run(100);
    port_writes = 0;
    for (int p = 0; p < NPORT; p++) port_writes += wr_grants[p];
    check(m_ihold_valid, "held scrub write moved to the internal hold");
    check(port_writes > 30, $sformatf("port writes go on past a held scrub write: %0d in 100 cycles", port_writes));
    check(iwr_grants == scrubs, "no new scrub write while one is held");
    issue_awaited();
    for (int c = 0; c < 40 && line_order.size() < 1; c++) run(1);
    check(line_order.size() >= 1 && line_order[0] == -2, $sformatf("held scrub write goes in after its WR: %p",
                                                                 line_order));
    for (int c = 0; c < 40 && iwr_grants == scrubs; c++) run(1);
    check(iwr_grants == scrubs + 1, "next scrub write granted after the held one went in");
    $display("tb_qos: internal hold done, %0d port writes in 100 cycles while a scrub write was held", port_writes);
    ecc_iwr_valid = 1'b0;
    iwr_manual = 1'b0;
    wr_whole_words = 1'b0;
    end_line();
    csr_ecc_en = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_qos: seed %0d", seed);
    csr_qos_class = '0;
    csr_qos_max_rd = '0;
    csr_qos_deadline = '0;
    csr_qos_rate = '0;
    csr_qos_depth = {NPORT{8'd1}};
    csr_age_limit = 12'd256;
    csr_ecc_en = 1'b0;
    axi_rd_addr = '0;
    axi_rd_rbl = '0;
    axi_wr_addr = '0;
    axi_wr_wbl = '0;
    axi_wr_mask = '0;
    map_rd_rank = '0;
    map_rd_bank = '0;
    map_rd_row = '0;
    map_rd_col = '0;
    map_wr_rank = '0;
    map_wr_bank = '0;
    map_wr_row = '0;
    map_wr_col = '0;
    req_pct = 0;
    ready_pct = 100;
    rel_pct = 0;
    done_pct = 0;
    fwd_pct = 0;
    queues_hold = 0;
    reset_all();

    // Run the held-write cases alone
    if ($test$plusargs("hold_only")) begin
      phase_hold();
      phase_line_wr_cycle();
      phase_line_chain();
      phase_internal_hold();
      $display("%0d passed, %0d failed", n_pass, n_fail);
      if (n_fail != 0) $fatal(1, "tb_qos failed");
      $finish;
    end

    seq_running = 1'b1;
    phase_deadline();
    phase_fair();
    phase_priority();
    phase_rates();
    phase_bucket_floor();
    phase_limit();
    phase_credits();
    phase_reset();
    phase_random(6);
    phase_ecc_credits();
    phase_ecc_fill_reserve();
    phase_ecc_random(4);
    csr_ecc_en = 1'b0;
    phase_hold();
    phase_line_wr_cycle();
    phase_line_chain();
    phase_internal_hold();
    phase_credits();
    phase_age_order();
    phase_insert_age_limits();
    phase_insert_age_retake();
    for (int k = 1; k <= 3; k++) phase_insert_age_rt(k, 64);
    phase_insert_age_rt(2, 0);
    phase_rt_reserve_off();
    phase_alloc_flags();
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_qos failed");
    $finish;
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 100000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_qos: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_qos: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_qos: %0d cycles", wd_cycles);

endmodule
