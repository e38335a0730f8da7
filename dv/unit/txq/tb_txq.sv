// Transaction queue unit testbench

module tb_txq;

  localparam RQ_N = 64;
  localparam WQ_N = 32;
  localparam NBUF = 128;
  // Buffer lines from 64 up have bit 6 set, the scrub bit of an internal read tag
  localparam SCRUB_LINES = 64;
  localparam NLINE = 256;
  localparam RAND_LINES = 8;
  localparam DRAIN_LIMIT = 20000;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT inputs
  reg csr_bl32;
  reg csr_ecc_en;
  reg [1:0] qos_rd_ins_kind;
  reg [1:0] qos_wr_ins_src;
  reg ecc_rsp_valid;
  reg ecc_rsp_wr;
  reg [5:0] ecc_rsp_idx;
  reg ecc_rsp_ok;
  reg ecc_rsp_ready;
  reg [3:0] ecc_rsp_line;
  reg [15:0] ecc_line_full;
  reg qos_wr_ins_rmw;
  reg [4:0] dp_rmw_idx;
  reg dp_rmw_done_valid;
  reg [4:0] dp_rmw_done_idx;
  reg [7:0] dp_rmw_done_poison;
  wire [63:0] txq_rq_fill_due;
  reg [63:0] qos_rq_late;
  wire [63:0] txq_rq_ecc_wait;
  wire [6:0] txq_rmw_wbl;
  wire [63:0] txq_rmw_mask;
  reg qos_rd_ins_valid;
  reg [2:0] qos_rd_ins_port;
  reg [1:0] qos_rd_ins_class;
  reg [27:0] qos_rd_ins_laddr;
  reg qos_rd_ins_rank;
  reg [3:0] qos_rd_ins_bank;
  reg [17:0] qos_rd_ins_row;
  reg [5:0] qos_rd_ins_col;
  reg [6:0] qos_rd_ins_rbl;
  reg qos_wr_ins_valid;
  reg [2:0] qos_wr_ins_port;
  reg [1:0] qos_wr_ins_class;
  reg [27:0] qos_wr_ins_laddr;
  reg qos_wr_ins_rank;
  reg [3:0] qos_wr_ins_bank;
  reg [17:0] qos_wr_ins_row;
  reg [5:0] qos_wr_ins_col;
  reg [6:0] qos_wr_ins_wbl;
  reg [63:0] qos_wr_ins_mask;
  reg [31:0] bnk_open;
  reg [32*18-1:0] bnk_open_row;
  reg [1:0] bnk_ev_valid;
  reg [7:0] bnk_ev_code;
  reg [1:0] bnk_ev_rank;
  reg [7:0] bnk_ev_bank;
  reg [35:0] bnk_ev_row;
  reg [1:0] bnk_ev_ap;
  reg bnk_col_issue_valid;
  reg bnk_col_issue_wr;
  reg [5:0] bnk_col_issue_idx;
  reg bnk_col_drop_valid;
  reg bnk_col_drop_wr;
  reg [5:0] bnk_col_drop_idx;
  reg [63:0] sch_rq_busy;
  reg [31:0] sch_wq_due;
  reg [31:0] sch_wq_busy;
  reg axi_merge_done;
  reg axi_fwd_done;
  reg qos_wr_hold_busy;
  reg qos_wr_ins_line_held;
  bit line_hold_req = 1'b0;

  // DUT outputs
  wire txq_rd_ins_ready;
  wire txq_wr_ins_ready;
  wire txq_wr_ins_held;
  wire txq_wr_ins_wait_valid;
  wire [4:0] txq_wr_ins_wait_idx;
  wire txq_rd_alloc_valid;
  wire [5:0] txq_rd_alloc_idx;
  wire [2:0] txq_rd_alloc_port;
  wire txq_rd_alloc_int;
  wire txq_ecc_req_valid;
  wire txq_ecc_req_wr;
  wire [5:0] txq_ecc_req_idx;
  wire [27:0] txq_ecc_req_laddr;
  wire txq_ecc_req_rt;
  wire [2:0] txq_ecc_req_port;
  wire [64*2-1:0] txq_rq_kind;
  wire [32*2-1:0] txq_wq_src;
  wire [32*8-1:0] txq_wq_poison;
  wire txq_wr_alloc_valid;
  wire [4:0] txq_wr_alloc_idx;
  wire [2:0] txq_wr_alloc_port;
  wire [1:0] txq_rd_rel_cnt;
  wire [1:0] txq_wr_rel_cnt;
  wire [7:0] txq_wr_vis;
  wire txq_fwd_valid;
  wire [6:0] txq_fwd_wbl;
  wire [6:0] txq_fwd_rbl;
  wire txq_mrg_valid;
  wire [6:0] txq_mrg_src;
  wire [6:0] txq_mrg_dst;
  wire [63:0] txq_mrg_mask;
  wire txq_free_valid;
  wire [6:0] txq_free_wbl;
  wire txq_rq_empty;
  wire txq_wq_empty;
  wire [1:0] txq_rank_pending;
  wire [63:0] txq_rq_valid;
  wire [63:0] txq_rq_ready;
  wire [63:0] txq_rq_hit;
  wire [63:0] txq_rq_rank;
  wire [64*4-1:0] txq_rq_bank;
  wire [64*18-1:0] txq_rq_row;
  wire [64*6-1:0] txq_rq_col;
  wire [64*2-1:0] txq_rq_class;
  wire [64*7-1:0] txq_rq_rbl;
  wire [31:0] txq_wq_valid;
  wire [31:0] txq_wq_ready;
  wire [31:0] txq_wq_hit;
  wire [31:0] txq_wq_rank;
  wire [32*4-1:0] txq_wq_bank;
  wire [32*18-1:0] txq_wq_row;
  wire [32*6-1:0] txq_wq_col;
  wire [32*2-1:0] txq_wq_class;
  wire [32*7-1:0] txq_wq_wbl;
  wire [32*64-1:0] txq_wq_mask;
  wire [31:0] txq_wq_lock;
  wire txq_rd_dep_wr;
  wire [31:0] txq_wq_blocks_rd;

  ard_txq dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_bl32           (csr_bl32),
      .csr_ecc_en         (csr_ecc_en),
      .qos_rd_ins_kind    (qos_rd_ins_kind),
      .qos_wr_ins_src     (qos_wr_ins_src),
      .qos_wr_ins_rmw     (qos_wr_ins_rmw),
      .dp_rmw_idx         (dp_rmw_idx),
      .dp_rmw_done_valid  (dp_rmw_done_valid),
      .dp_rmw_done_idx    (dp_rmw_done_idx),
      .dp_rmw_done_poison (dp_rmw_done_poison),
      .txq_rq_fill_due    (txq_rq_fill_due),
      .qos_rq_late        (qos_rq_late),
      .txq_rq_ecc_wait    (txq_rq_ecc_wait),
      .txq_rmw_wbl        (txq_rmw_wbl),
      .txq_rmw_mask       (txq_rmw_mask),
      .ecc_rsp_valid      (ecc_rsp_valid),
      .ecc_rsp_wr         (ecc_rsp_wr),
      .ecc_rsp_idx        (ecc_rsp_idx),
      .ecc_rsp_ok         (ecc_rsp_ok),
      .ecc_rsp_ready      (ecc_rsp_ready),
      .ecc_rsp_line       (ecc_rsp_line),
      .ecc_line_full      (ecc_line_full),
      .txq_rd_alloc_int   (txq_rd_alloc_int),
      .txq_ecc_req_valid  (txq_ecc_req_valid),
      .txq_ecc_req_wr     (txq_ecc_req_wr),
      .txq_ecc_req_idx    (txq_ecc_req_idx),
      .txq_ecc_req_laddr  (txq_ecc_req_laddr),
      .txq_ecc_req_rt     (txq_ecc_req_rt),
      .txq_ecc_req_port   (txq_ecc_req_port),
      .txq_rq_kind        (txq_rq_kind),
      .txq_wq_src         (txq_wq_src),
      .txq_wq_poison      (txq_wq_poison),
      .qos_rd_ins_valid   (qos_rd_ins_valid),
      .qos_rd_ins_port    (qos_rd_ins_port),
      .qos_rd_ins_class   (qos_rd_ins_class),
      .qos_rd_ins_laddr   (qos_rd_ins_laddr),
      .qos_rd_ins_rank    (qos_rd_ins_rank),
      .qos_rd_ins_bank    (qos_rd_ins_bank),
      .qos_rd_ins_row     (qos_rd_ins_row),
      .qos_rd_ins_col     (qos_rd_ins_col),
      .qos_rd_ins_rbl     (qos_rd_ins_rbl),
      .qos_wr_ins_valid   (qos_wr_ins_valid),
      .qos_wr_ins_port    (qos_wr_ins_port),
      .qos_wr_ins_class   (qos_wr_ins_class),
      .qos_wr_ins_laddr   (qos_wr_ins_laddr),
      .qos_wr_ins_rank    (qos_wr_ins_rank),
      .qos_wr_ins_bank    (qos_wr_ins_bank),
      .qos_wr_ins_row     (qos_wr_ins_row),
      .qos_wr_ins_col     (qos_wr_ins_col),
      .qos_wr_ins_wbl     (qos_wr_ins_wbl),
      .qos_wr_ins_mask    (qos_wr_ins_mask),
      .bnk_open           (bnk_open),
      .bnk_open_row       (bnk_open_row),
      .bnk_ev_valid       (bnk_ev_valid),
      .bnk_ev_code        (bnk_ev_code),
      .bnk_ev_rank        (bnk_ev_rank),
      .bnk_ev_bank        (bnk_ev_bank),
      .bnk_ev_row         (bnk_ev_row),
      .bnk_ev_ap          (bnk_ev_ap),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr   (bnk_col_issue_wr),
      .bnk_col_issue_idx  (bnk_col_issue_idx),
      .bnk_col_drop_valid (bnk_col_drop_valid),
      .bnk_col_drop_wr    (bnk_col_drop_wr),
      .bnk_col_drop_idx   (bnk_col_drop_idx),
      .sch_rq_busy        (sch_rq_busy),
      .sch_wq_busy        (sch_wq_busy),
      .sch_wq_due         (sch_wq_due),
      .axi_merge_done     (axi_merge_done),
      .axi_fwd_done       (axi_fwd_done),
      .qos_wr_hold_busy   (qos_wr_hold_busy),
      .qos_wr_ins_line_held(qos_wr_ins_line_held),
      .txq_rd_ins_ready   (txq_rd_ins_ready),
      .txq_wr_ins_ready   (txq_wr_ins_ready),
      .txq_wr_ins_held    (txq_wr_ins_held),
      .txq_wr_ins_wait_valid(txq_wr_ins_wait_valid),
      .txq_wr_ins_wait_idx(txq_wr_ins_wait_idx),
      .txq_rd_alloc_valid (txq_rd_alloc_valid),
      .txq_rd_alloc_idx   (txq_rd_alloc_idx),
      .txq_rd_alloc_port  (txq_rd_alloc_port),
      .txq_wr_alloc_valid (txq_wr_alloc_valid),
      .txq_wr_alloc_idx   (txq_wr_alloc_idx),
      .txq_wr_alloc_port  (txq_wr_alloc_port),
      .txq_rd_rel_cnt     (txq_rd_rel_cnt),
      .txq_wr_rel_cnt     (txq_wr_rel_cnt),
      .txq_wr_vis         (txq_wr_vis),
      .txq_fwd_valid      (txq_fwd_valid),
      .txq_fwd_wbl        (txq_fwd_wbl),
      .txq_fwd_rbl        (txq_fwd_rbl),
      .txq_mrg_valid      (txq_mrg_valid),
      .txq_mrg_src        (txq_mrg_src),
      .txq_mrg_dst        (txq_mrg_dst),
      .txq_mrg_mask       (txq_mrg_mask),
      .txq_free_valid     (txq_free_valid),
      .txq_free_wbl       (txq_free_wbl),
      .txq_rq_empty       (txq_rq_empty),
      .txq_wq_empty       (txq_wq_empty),
      .txq_rank_pending   (txq_rank_pending),
      .txq_rq_valid       (txq_rq_valid),
      .txq_rq_ready       (txq_rq_ready),
      .txq_rq_hit         (txq_rq_hit),
      .txq_rq_rank        (txq_rq_rank),
      .txq_rq_bank        (txq_rq_bank),
      .txq_rq_row         (txq_rq_row),
      .txq_rq_col         (txq_rq_col),
      .txq_rq_class       (txq_rq_class),
      .txq_rq_rbl         (txq_rq_rbl),
      .txq_wq_valid       (txq_wq_valid),
      .txq_wq_ready       (txq_wq_ready),
      .txq_wq_hit         (txq_wq_hit),
      .txq_wq_rank        (txq_wq_rank),
      .txq_wq_bank        (txq_wq_bank),
      .txq_wq_row         (txq_wq_row),
      .txq_wq_col         (txq_wq_col),
      .txq_wq_class       (txq_wq_class),
      .txq_wq_wbl         (txq_wq_wbl),
      .txq_wq_mask        (txq_wq_mask),
      .txq_wq_lock        (txq_wq_lock),
      .txq_wq_ecc_wait    (),
      .txq_rd_dep_wr      (txq_rd_dep_wr),
      .txq_wq_blocks_rd   (txq_wq_blocks_rd)
  );

  // Loop bounds kept in variables so that loops stay loops in every simulator
  int rq_n = RQ_N;
  int wq_n = WQ_N;
  int nbuf = NBUF;
  int nline = NLINE;
  int nbyte = 64;
  int nbank = 16;
  int nrank = 2;

  // Scoreboard counters
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    /*verilator no_inline_task*/
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // Seeded generator, the same in every simulator
  int unsigned rng_state;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    rnd = (range == 0) ? 0 : rng_state % range;
  endfunction

  // Line geometry: two ranks, two banks, two rows per bank among the random lines
  function automatic bit [27:0] line_laddr(input int line);
    line_laddr = csr_bl32 ? 28'(line * 2) : 28'(line);
  endfunction

  function automatic bit line_rank(input int line);
    line_rank = line[0];
  endfunction

  function automatic bit [3:0] line_bank(input int line);
    line_bank = 4'((line >> 1) & 1);
  endfunction

  function automatic bit [17:0] line_row(input int line);
    line_row = 18'(line >> 2);
  endfunction

  function automatic int access_bytes();
    access_bytes = csr_bl32 ? 64 : 32;
  endfunction

  // Data model: every byte holds the version of the write that produced it
  int wbuf[NBUF][64];
  bit wbl_used[NBUF];
  bit rbl_used[NBUF];
  int rd_expect[NBUF][64];
  int rd_line[NBUF];
  int ref_mem[NLINE][64];
  int dram[NLINE][64];
  int version = 0;

  // Entry bookkeeping from the DUT's allocation reports
  int rq_rbl_of[RQ_N];
  bit rq_known[RQ_N];
  int wq_line_of[WQ_N];
  int wq_wbl_of[WQ_N];
  bit [63:0] wq_mask_of[WQ_N];
  int wq_expect[WQ_N][64];
  bit wq_known[WQ_N];
  int line_writes[NLINE][$];

  // Credits as the insert arbiter counts them
  int rd_credit;
  int wr_credit;
  int rd_rel_seen = 0;
  int wr_rel_seen = 0;

  // Write hold of the insert arbiter: a port write held for its line for two cycles leaves the
  // insert register and returns once the write it waits for has issued
  bit hold_model = 1'b0;
  bit held_seen;
  bit held_wait_valid;
  int held_wait;
  bit hold_valid = 1'b0;
  bit hold_retry;
  bit hold_from;
  int hold_wait;
  int hold_line;
  int hold_wbl;
  int hold_src;
  int hold_class;
  bit hold_rmw;
  bit [63:0] hold_mask;
  int hold_port;
  int hold_moves = 0;

  // Pending inserts (held until accepted)
  bit rd_pend;
  int rd_pend_line;
  int rd_pend_rbl;
  bit wr_pend;
  int wr_pend_line;
  int wr_pend_wbl;
  bit [63:0] wr_pend_mask;

  // Inserts accepted in the previous cycle
  bit acc_rd;
  int acc_rd_rbl;
  int acc_rd_line;
  int acc_rd_port;
  bit acc_wr;
  int acc_wr_wbl;
  int acc_wr_line;
  int acc_wr_port;
  bit [63:0] acc_wr_mask;

  // Scripted inserts and picks
  bit script_mode = 1'b0;
  int script_rd_q[$];
  int script_wr_q[$];
  bit [63:0] script_wr_mask_q[$];
  bit pick_en = 1'b1;
  bit rows_en = 1'b1;
  bit force_pick = 1'b0;
  bit force_pick_wr;
  int force_pick_idx;
  bit force_pick_drop;
  bit force_pick_missed = 1'b0;
  int copy_delay_fixed = 0;
  int last_rd_alloc_idx;
  int last_wr_alloc_idx;
  bit last_wr_merged;
  bit last_rd_fwd;
  int rd_accepted_cycle;
  int rd_issue_cycle = -1;
  int rd_issue_idx = -1;
  int wr_accepted_cycle;
  int rd_ins_count = 0;
  int wr_ins_count = 0;
  int port_wr_ins_count = 0;
  int fwd_count = 0;
  int merge_count = 0;
  int adopt_count = 0;
  int rd_done_count = 0;
  int wr_issue_count = 0;
  int vis_count = 0;
  int drop_lock_count = 0;
  int hold_wr_count = 0;
  int hold_rd_count = 0;

  // ECC model: kinds of inserts, line pins and grants
  localparam int ELINE_BASE = 192;
  localparam int KIND_PORT = 0;
  localparam int KIND_FILL = 2;
  localparam int KIND_INT = 3;
  localparam int SRC_PORT = 0;
  localparam int SRC_ECCWB = 1;
  localparam int SRC_SCRUB = 2;
  localparam int SRC_ZERO = 3;
  bit ecc_mix = 1'b0;
  int rd_pend_kind = KIND_PORT;
  int rd_pend_class;
  int wr_pend_src = SRC_PORT;
  int acc_rd_kind;
  int acc_rd_class;
  int acc_wr_src;
  int rq_kind_of[RQ_N];
  bit rq_rt_of[RQ_N];
  int rq_port_of[RQ_N];
  int rq_dep_serial[RQ_N];
  int wq_src_of[WQ_N];
  int wq_serial_of[WQ_N];
  int write_serial = 0;
  bit live_serial[int];
  bit m_pinned[RQ_N];
  bit m_rd_ok[RQ_N];
  int m_line[RQ_N];
  bit m_rd_busy[RQ_N];
  bit m_granted[WQ_N];
  bit m_wr_busy[WQ_N];
  bit m_wpin[WQ_N];
  int max_wpin = 0;
  bit inherit_mode = 1'b0;
  bit force_rsp_ready = 1'b0;
  bit refuse_reads = 1'b0;
  bit [WQ_N-1:0] refuse_wr_mask = '0;
  bit [63:0] war_allow = 64'h0;
  bit force_rsp_ready_val;
  int force_rd_kind = -1;
  int force_rd_class = -1;
  int force_rd_payload;
  int fill_due_seen = 0;
  int rsp_due_q[$];
  bit rsp_wr_q[$];
  int rsp_idx_q[$];
  int p_rsp_ok = 75;
  int ecc_req_count = 0;
  int ecc_ok_count = 0;
  int ecc_rt_first = 0;
  int last_ecc_req_cycle = -10;
  bit last_ecc_req_wr;

  // RMW model
  bit rmw_mode = 1'b0;
  bit wr_pend_rmw;
  int wr_pend_class;
  bit acc_wr_rmw;
  int acc_wr_class;
  int acc_wr_prior[64];
  int rq_mline[RQ_N];
  int rq_fill_parent[RQ_N];
  bit wq_rmw_pend[WQ_N];
  bit [7:0] wq_poison_of[WQ_N];
  int wq_prior[WQ_N][64];
  int rmw_parent_q[$];
  int rmw_due_q[$];
  int rmw_snap[WQ_N][64];
  int rmw_look = -1;
  int rmw_count = 0;
  int rmw_pass_count = 0;
  int poison_count = 0;

  function automatic bit [7:0] words_full(input bit [63:0] m);
    for (int k = 0; k < 8; k++) words_full[k] = &m[k*8+:8];
  endfunction

  function automatic bit part_word(input bit [63:0] m);
    part_word = 1'b0;
    for (int k = 0; k < 8; k++) if (|m[k*8+:8] && !(&m[k*8+:8])) part_word = 1'b1;
  endfunction

  // Traffic mix
  int p_rd = 40;
  int p_wr = 35;
  int rand_lines = RAND_LINES;
  int copy_delay_max = 6;

  // Copy models
  bit fwd_busy;
  int fwd_timer;
  int fwd_wbl;
  int fwd_rbl;
  int fwd_recent;
  bit mrg_busy;
  int mrg_timer;
  int mrg_src;
  int mrg_dst;
  bit [63:0] mrg_mask;
  int mrg_recent;

  // Pick pipeline: stage 1 and stage 2 (the bank check)
  bit p1_valid;
  bit p1_wr;
  int p1_idx;
  bit p1_drop;
  int p1_buf;
  bit [63:0] p1_mask;
  bit p2_valid;
  bit p2_wr;
  int p2_idx;
  bit p2_drop;
  int p2_buf;
  bit [63:0] p2_mask;

  // Bank model
  bit open_q[2][16];
  int open_row_q[2][16];

  // Find a free buffer line
  function automatic int find_free(input bit is_wr);
    int start;
    start = rnd(NBUF);
    for (int k = 0; k < nbuf; k++) begin
      int b;
      b = (start + k) % NBUF;
      if (is_wr ? !wbl_used[b] : !rbl_used[b]) return b;
    end
    return -1;
  endfunction

  // Find a free read buffer line whose number has the scrub bit set
  function automatic int find_free_scrub();
    int start;
    start = rnd(SCRUB_LINES);
    for (int k = 0; k < SCRUB_LINES; k++) begin
      int b;
      b = SCRUB_LINES + (start + k) % SCRUB_LINES;
      if (!rbl_used[b]) return b;
    end
    return -1;
  endfunction

  // Choose a write mask from the usual shapes
  function automatic bit [63:0] pick_mask();
    bit [63:0] m;
    int kind;
    kind = rnd(6);
    case (kind)
      0, 1: m = {64{1'b1}};
      2: m = {32'h0, 32'hffff_ffff};
      3: m = {32'hffff_ffff, 32'h0};
      4: m = 64'h1 << rnd(64);
      default: m = {32'(rnd(32'hffff_ffff)), 32'(rnd(32'hffff_ffff))};
    endcase
    if (!csr_bl32) m[63:32] = 32'h0;
    if (m == 64'h0) m = 64'h1;
    return m;
  endfunction

  // Start a read access: reserve its line and record what it must return
  task automatic make_read(input int line);
    /*verilator no_inline_task*/
    int b;
    rd_pend_kind = KIND_PORT;
    if (ecc_mix) begin
      int k;
      k = rnd(100);
      if (k < 15) rd_pend_kind = KIND_FILL;
      else if (k < 30) rd_pend_kind = KIND_INT;
    end
    if (force_rd_kind >= 0) rd_pend_kind = force_rd_kind;
    b = find_free(1'b0);

    // A forced ECC fill names its cache line in the low payload bits
    if (force_rd_kind == KIND_FILL) begin
      for (int k = 0; k < 8; k++) begin
        if (!rbl_used[force_rd_payload+16*k]) begin
          b = force_rd_payload + 16 * k;
          break;
        end
      end
    end

    // Tag an internal read as a scrub read, as the ECC unit does
    // An internal read without the scrub bit is an RMW fill, whose payload names its parent write.
    if (rd_pend_kind == KIND_INT) begin
      int s;
      s = find_free_scrub();
      if (s >= 0) b = s;
      else rd_pend_kind = KIND_PORT;
    end
    rbl_used[b] = 1'b1;
    rd_pend = 1'b1;
    rd_pend_line = (rd_pend_kind == KIND_FILL) ? ELINE_BASE + line : line;
    rd_pend_rbl = b;
    rd_pend_class = rnd(3);
    if (force_rd_class >= 0) rd_pend_class = force_rd_class;
    qos_rd_ins_valid = 1'b1;
    qos_rd_ins_kind = 2'(rd_pend_kind);
    qos_rd_ins_port = (rd_pend_kind == KIND_PORT) ? 3'(rnd(8)) : 3'd0;
    qos_rd_ins_class = 2'(rd_pend_class);
    qos_rd_ins_laddr = line_laddr(line);
    qos_rd_ins_rank = line_rank(line);
    qos_rd_ins_bank = line_bank(line);
    qos_rd_ins_row = line_row(line);
    qos_rd_ins_col = 6'(line);
    qos_rd_ins_rbl = 7'(b);
  endtask

  // Start a write access: fill its buffer line with a new version
  task automatic make_write(input int line, input bit [63:0] mask);
    /*verilator no_inline_task*/
    int b;
    b = find_free(1'b1);
    wbl_used[b] = 1'b1;
    version++;
    for (int i = 0; i < nbyte; i++) wbuf[b][i] = mask[i] ? version : -1;
    wr_pend = 1'b1;
    wr_pend_src = SRC_PORT;
    if (ecc_mix) begin
      int k;
      k = rnd(100);
      if (k < 12) wr_pend_src = SRC_ECCWB;
      else if (k < 20) wr_pend_src = SRC_SCRUB;
      else if (k < 26) wr_pend_src = SRC_ZERO;
    end
    wr_pend_line = (wr_pend_src == SRC_ECCWB) ? ELINE_BASE + line : line;
    wr_pend_wbl = b;
    wr_pend_mask = mask;
    qos_wr_ins_valid = 1'b1;
    qos_wr_ins_src = 2'(wr_pend_src);
    qos_wr_ins_port = (wr_pend_src == SRC_PORT) ? 3'(rnd(8)) : 3'd0;
    qos_wr_ins_class = 2'(rnd(3));
    qos_wr_ins_laddr = line_laddr(line);
    qos_wr_ins_rank = line_rank(line);
    qos_wr_ins_bank = line_bank(line);
    qos_wr_ins_row = line_row(line);
    qos_wr_ins_col = 6'(line);
    qos_wr_ins_wbl = 7'(b);
    qos_wr_ins_mask = mask;
    wr_pend_class = qos_wr_ins_class;
    wr_pend_rmw = rmw_mode && csr_ecc_en && wr_pend_src == SRC_PORT && part_word(mask);
    qos_wr_ins_rmw = wr_pend_rmw;

  endtask

  // Does a read entry of this line wait, for a write or for its check bytes
  function automatic bit line_read_waits(input int line);
    for (int r = 0; r < rq_n; r++) begin
      if (txq_rq_valid[r] && !txq_rq_ready[r] && rq_known[r] && rq_mline[r] == line)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Does a read entry of this line wait for a write that has not issued
  function automatic bit line_read_waits_write(input int line);
    for (int r = 0; r < rq_n; r++) begin
      if (rq_known[r] && rq_mline[r] == line && rq_dep_serial[r] >= 0 &&
          live_serial.exists(rq_dep_serial[r]))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Is a write to this line held at insert by the same-line rules
  // With ECC on a write that does not merge also waits for every unissued write of its data line.
  function automatic bit write_waits_line(input int line);
    if (line_read_waits_write(line)) return 1'b1;
    return csr_ecc_en && line < ELINE_BASE && line_writes[line].size() > 0;
  endfunction

  // Remove an issued write from its line order
  task automatic retire_write(input int idx);
    /*verilator no_inline_task*/
    int line;
    line = wq_line_of[idx];
    check(line_writes[line].size() > 0 && line_writes[line][0] == idx,
          $sformatf("write entry %0d issued out of line order", idx));
    if (line_writes[line].size() > 0 && line_writes[line][0] == idx) begin
      void'(line_writes[line].pop_front());
    end else begin
      foreach (line_writes[line][k]) begin
        if (line_writes[line][k] == idx) begin
          line_writes[line].delete(k);
          break;
        end
      end
    end
  endtask

  // Compare returned bytes with the reference
  task automatic check_read(input int rbl, input int src_kind, input int src);
    /*verilator no_inline_task*/
    bit ok;
    int bad;
    ok = 1'b1;
    bad = -1;
    for (int i = 0; i < access_bytes(); i++) begin
      int got;
      got = (src_kind == 0) ? dram[src][i] : wbuf[src][i];
      if (got != rd_expect[rbl][i]) begin
        ok = 1'b0;
        if (bad < 0) bad = i;
      end
    end
    check(ok, $sformatf("read rbl %0d line %0d %s: byte %0d is version %0d, expected %0d", rbl,
                        rd_line[rbl], src_kind == 0 ? "from DRAM" : "forwarded", bad,
                        (bad < 0) ? 0 : ((src_kind == 0) ? dram[src][bad] : wbuf[src][bad]),
                        (bad < 0) ? 0 : rd_expect[rbl][bad]));
    rbl_used[rbl] = 1'b0;
    rd_done_count++;
  endtask

  // Process the DUT's registered reports of the previous cycle
  task automatic step_reports();
    /*verilator no_inline_task*/
    int hits;

    // Read insert outcome
    hits = int'(txq_rd_alloc_valid) + int'(txq_fwd_valid);
    check(hits == int'(acc_rd) + int'(acc_wr && acc_wr_rmw),
          $sformatf("read insert outcome count %0d", hits));
    check(!(acc_rd && acc_wr && acc_wr_rmw), "read inserted beside a sub-word write");
    if (acc_wr && acc_wr_rmw && txq_rd_alloc_valid) begin
      int idx;
      idx = txq_rd_alloc_idx;
      check(!rq_known[idx], $sformatf("RMW fill entry %0d allocated twice", idx));
      check(txq_wr_alloc_valid && txq_rd_alloc_int && txq_rq_kind[idx*2+:2] == 2'd3 &&
            txq_rq_rbl[idx*7+:7] == {2'b00, txq_wr_alloc_idx} &&
            txq_rq_row[idx*18+:18] == line_row(acc_wr_line) && txq_rq_rank[idx] == line_rank(acc_wr_line),
            "RMW fill entry fields");
      rq_known[idx] = 1'b1;
      rq_rbl_of[idx] = txq_wr_alloc_idx;
      rq_kind_of[idx] = KIND_INT;
      rq_rt_of[idx] = acc_wr_class == 2;
      rq_port_of[idx] = 0;
      rq_mline[idx] = acc_wr_line;
      rq_fill_parent[idx] = txq_wr_alloc_idx;
      rq_dep_serial[idx] = -1;
      if (line_writes[acc_wr_line].size() > 0)
        rq_dep_serial[idx] = wq_serial_of[line_writes[acc_wr_line][$]];
      m_pinned[idx] = 1'b0;
      m_rd_ok[idx] = !csr_ecc_en;
      m_rd_busy[idx] = 1'b0;
    end
    if (acc_rd && txq_rd_alloc_valid) begin
      int idx;
      idx = txq_rd_alloc_idx;
      check(!rq_known[idx], $sformatf("read entry %0d allocated twice", idx));
      rq_known[idx] = 1'b1;
      rq_rbl_of[idx] = acc_rd_rbl;
      rq_kind_of[idx] = acc_rd_kind;
      rq_mline[idx] = acc_rd_line;
      rq_fill_parent[idx] = -1;
      rq_rt_of[idx] = acc_rd_class == 2;
      rq_port_of[idx] = acc_rd_port;
      rq_dep_serial[idx] = -1;
      if (line_writes[acc_rd_line].size() > 0)
        rq_dep_serial[idx] = wq_serial_of[line_writes[acc_rd_line][$]];
      m_pinned[idx] = 1'b0;
      m_rd_ok[idx] = !csr_ecc_en || acc_rd_kind == KIND_FILL;
      m_rd_busy[idx] = 1'b0;
      check(txq_rd_alloc_int == (acc_rd_kind != KIND_PORT) && txq_rq_kind[idx*2+:2] == 2'(acc_rd_kind),
            "read entry kind");
      last_rd_alloc_idx = idx;
      last_rd_fwd = 1'b0;
      check(txq_rd_alloc_port == 3'(acc_rd_port) && txq_rq_rbl[idx*7+:7] == 7'(acc_rd_rbl) &&
            txq_rq_row[idx*18+:18] == line_row(acc_rd_line % ELINE_BASE) &&
            txq_rq_bank[idx*4+:4] == line_bank(acc_rd_line % ELINE_BASE) &&
            txq_rq_rank[idx] == line_rank(acc_rd_line % ELINE_BASE),
            "read entry fields");
    end
    if (acc_rd && txq_fwd_valid) begin
      int youngest;
      check(!fwd_busy, "second forward while one is in flight");
      check(acc_rd_kind == KIND_PORT, "forward to an internal read");
      check(txq_fwd_rbl == 7'(acc_rd_rbl), "forward return line");
      youngest = line_writes[acc_rd_line].size() > 0 ? line_writes[acc_rd_line][$] : -1;
      check(youngest >= 0 && txq_fwd_wbl == 7'(wq_wbl_of[youngest]),
            "forward not from the youngest write of the line");
      if (youngest >= 0) begin
        check(csr_bl32 ? (&wq_mask_of[youngest]) : (&wq_mask_of[youngest][31:0]),
              "forward from a write that does not cover the read");
        check(wq_src_of[youngest] == SRC_PORT, "forward from an internal write");
        check(wq_poison_of[youngest] == 8'h0 && !wq_rmw_pend[youngest],
              "forward from a poisoned write or one waiting for its RMW fill");
      end
      fwd_busy = 1'b1;
      fwd_timer = copy_delay_fixed > 0 ? copy_delay_fixed : 1 + rnd(copy_delay_max);
      fwd_wbl = txq_fwd_wbl;
      fwd_rbl = txq_fwd_rbl;
      fwd_count++;
      last_rd_fwd = 1'b1;
    end

    // Write insert outcome
    hits = int'(txq_wr_alloc_valid) + int'(txq_mrg_valid) + int'(txq_free_valid);
    check(hits == int'(acc_wr), $sformatf("write insert outcome count %0d", hits));
    check(txq_wr_vis == ((acc_wr && acc_wr_src == SRC_PORT) ? (8'h1 << acc_wr_port) : 8'h0),
          "write visibility pulse");
    if (txq_wr_vis != 8'h0) vis_count++;
    if (acc_wr && txq_wr_alloc_valid) begin
      int idx;
      idx = txq_wr_alloc_idx;
      check(!wq_known[idx], $sformatf("write entry %0d allocated twice", idx));
      check(!csr_ecc_en || acc_wr_src == SRC_ECCWB || line_writes[acc_wr_line].size() == 0,
            $sformatf("write entry %0d inserted behind an unissued write of its line", idx));
      wq_known[idx] = 1'b1;
      wq_src_of[idx] = acc_wr_src;
      write_serial++;
      wq_serial_of[idx] = write_serial;
      live_serial[write_serial] = 1'b1;
      m_granted[idx] = !csr_ecc_en || acc_wr_src == SRC_ECCWB;
      wq_rmw_pend[idx] = acc_wr_rmw;
      wq_poison_of[idx] = 8'h0;
      for (int i = 0; i < nbyte; i++) wq_prior[idx][i] = acc_wr_prior[i];
      m_wr_busy[idx] = 1'b0;
      check(txq_wq_src[idx*2+:2] == 2'(acc_wr_src), "write entry source");
      wq_line_of[idx] = acc_wr_line;
      wq_wbl_of[idx] = acc_wr_wbl;
      wq_mask_of[idx] = acc_wr_mask;
      for (int i = 0; i < nbyte; i++) wq_expect[idx][i] = acc_wr_mask[i] ? wbuf[acc_wr_wbl][i] : -1;
      line_writes[acc_wr_line].push_back(idx);
      last_wr_alloc_idx = idx;
      last_wr_merged = 1'b0;
      check(txq_wr_alloc_port == 3'(acc_wr_port) && txq_wq_wbl[idx*7+:7] == 7'(acc_wr_wbl) &&
            txq_wq_mask[idx*64+:64] == acc_wr_mask && txq_wq_row[idx*18+:18] ==
            line_row(acc_wr_line % ELINE_BASE), "write entry fields");
    end
    if (acc_wr && (txq_mrg_valid || txq_free_valid)) begin
      int youngest;
      youngest = line_writes[acc_wr_line].size() > 0 ? line_writes[acc_wr_line][$] : -1;
      last_wr_merged = 1'b1;
      check(youngest >= 0, "merge into a line without a queued write");
      check(acc_wr_src == SRC_PORT && (youngest < 0 || wq_src_of[youngest] == SRC_PORT),
            "merge of or into an internal write");
      check(!acc_wr_rmw, "sub-word write merged with ECC on");
      if (youngest >= 0) wq_poison_of[youngest] &= ~words_full(acc_wr_mask);
      if (youngest >= 0) begin
        if (txq_mrg_valid) begin
          check(!mrg_busy, "second merge copy while one is in flight");
          check(txq_mrg_dst == 7'(wq_wbl_of[youngest]) && txq_mrg_src == 7'(acc_wr_wbl) &&
                txq_mrg_mask == acc_wr_mask, "merge copy not into the youngest write");
          check((wq_mask_of[youngest] & ~acc_wr_mask) != 64'h0, "copy merge of a covering write");
          wq_mask_of[youngest] = wq_mask_of[youngest] | acc_wr_mask;
          for (int i = 0; i < nbyte; i++)
            if (acc_wr_mask[i]) wq_expect[youngest][i] = wbuf[acc_wr_wbl][i];
          mrg_busy = 1'b1;
          mrg_timer = copy_delay_fixed > 0 ? copy_delay_fixed : 1 + rnd(copy_delay_max);
          mrg_src = txq_mrg_src;
          mrg_dst = txq_mrg_dst;
          mrg_mask = txq_mrg_mask;
          merge_count++;
        end else begin
          check(txq_free_wbl == 7'(wq_wbl_of[youngest]), "adopting merge not into the youngest");
          check((wq_mask_of[youngest] & ~acc_wr_mask) == 64'h0, "adopting merge does not cover");
          check(wbl_used[txq_free_wbl], "freed write line not in use");
          wbl_used[txq_free_wbl] = 1'b0;
          wq_wbl_of[youngest] = acc_wr_wbl;
          wq_mask_of[youngest] = acc_wr_mask;
          for (int i = 0; i < nbyte; i++)
            wq_expect[youngest][i] = acc_wr_mask[i] ? wbuf[acc_wr_wbl][i] : -1;
          adopt_count++;
        end
        mrg_recent = 3;
      end
    end

    // Count releases from the next cycle on, as a registered arbiter sees them
    rd_credit += rd_rel_seen;
    wr_credit += wr_rel_seen;
    rd_rel_seen = txq_rd_rel_cnt;
    wr_rel_seen = txq_wr_rel_cnt;
    check(rd_credit <= RQ_N && wr_credit <= WQ_N, "credit count above queue size");
  endtask

  // Data path stand-in for RMW: merge the fill under the inverted mask, then report it
  task automatic step_rmw();
    /*verilator no_inline_task*/
    dp_rmw_done_valid = 1'b0;
    dp_rmw_done_idx = 5'd0;
    dp_rmw_done_poison = 8'h0;

    // Check the parent lookup and the poison of every write entry
    if (rmw_look >= 0 && wq_known[rmw_look]) begin
      check(txq_rmw_wbl == 7'(wq_wbl_of[rmw_look]) && txq_rmw_mask == wq_mask_of[rmw_look],
            "RMW parent lookup");
    end
    for (int w = 0; w < wq_n; w++) begin
      if (wq_known[w]) begin
        check(txq_wq_poison[w*8+:8] == wq_poison_of[w], $sformatf("poison of write entry %0d", w));
        check(txq_wq_mask[w*64+:64] == wq_mask_of[w], $sformatf("mask of write entry %0d", w));
      end
    end
    rmw_look = -1;
    if (rmw_parent_q.size() > 0) begin
      rmw_look = rmw_parent_q[rnd(rmw_parent_q.size())];
      dp_rmw_idx = 5'(rmw_look);
    end

    // Finish the oldest merge when due
    if (rmw_due_q.size() > 0 && rmw_due_q[0] <= cycle) begin
      int parent;
      int b;
      bit [63:0] full;
      bit [7:0] bad;
      void'(rmw_due_q.pop_front());
      parent = rmw_parent_q.pop_front();
      b = wq_wbl_of[parent];
      full = csr_bl32 ? {64{1'b1}} : {32'h0, 32'hffff_ffff};
      for (int i = 0; i < nbyte; i++) begin
        if (full[i] && !wq_mask_of[parent][i]) begin
          wbuf[b][i] = rmw_snap[parent][i];
          wq_expect[parent][i] = rmw_snap[parent][i];
        end
      end
      bad = (rnd(4) == 0) ? 8'(rnd(256)) : 8'h0;
      if (!csr_bl32) bad[7:4] = 4'h0;
      dp_rmw_done_valid = 1'b1;
      dp_rmw_done_idx = 5'(parent);
      dp_rmw_done_poison = bad;
      wq_poison_of[parent] = bad & ~words_full(wq_mask_of[parent]);
      if (wq_poison_of[parent] != 8'h0) poison_count++;
      wq_mask_of[parent] = full;
      wq_rmw_pend[parent] = 1'b0;
      rmw_count++;
    end
  endtask

  // ECC cache stand-in: check each line request, answer it two cycles later
  task automatic step_ecc();
    /*verilator no_inline_task*/
    ecc_rsp_valid = 1'b0;
    ecc_rsp_wr = 1'b0;
    ecc_rsp_idx = 6'd0;
    ecc_rsp_ok = 1'b0;
    ecc_rsp_ready = 1'b0;
    ecc_rsp_line = 4'd0;

    // Check the request against the queue rules
    if (txq_ecc_req_valid) begin
      int idx;
      idx = txq_ecc_req_idx;
      ecc_req_count++;
      check(csr_ecc_en, "ECC line request with ECC off");
      if (txq_ecc_req_wr) begin
        int line;
        check(idx < WQ_N && wq_known[idx], $sformatf("ECC request for free write entry %0d", idx));
        line = wq_line_of[idx];
        check(wq_src_of[idx] != SRC_ECCWB, "ECC request for a write-back");
        check(!m_granted[idx] && !m_wr_busy[idx], $sformatf("second ECC request for write entry %0d", idx));
        check(line_writes[line].size() > 0 && line_writes[line][0] == idx,
              $sformatf("ECC request for write entry %0d behind an older write", idx));
        check(txq_ecc_req_laddr == line_laddr(line % ELINE_BASE) && !txq_ecc_req_rt,
              "ECC request fields of a write");
        m_wr_busy[idx] = 1'b1;
      end else begin
        int line;
        check(rq_known[idx], $sformatf("ECC request for free read entry %0d", idx));
        line = rq_mline[idx];
        check(rq_kind_of[idx] != KIND_FILL, "ECC request for an ECC fill");
        check(!m_pinned[idx] && !m_rd_busy[idx], $sformatf("second ECC request for read entry %0d", idx));
        check(rq_dep_serial[idx] < 0 || !live_serial.exists(rq_dep_serial[idx]),
              $sformatf("ECC request for read entry %0d that waits for a write", idx));
        check(txq_ecc_req_laddr == line_laddr(line % ELINE_BASE) && (txq_ecc_req_rt == rq_rt_of[idx] || war_allow[idx]) &&
              txq_ecc_req_port == ((rq_kind_of[idx] == KIND_PORT) ? 3'(rq_port_of[idx]) : 3'd0),
              "ECC request fields of a read");
        if (txq_ecc_req_rt) ecc_rt_first++;
        m_rd_busy[idx] = 1'b1;
      end
      last_ecc_req_cycle = cycle;
      last_ecc_req_wr = txq_ecc_req_wr;
      rsp_due_q.push_back(cycle + 2);
      rsp_wr_q.push_back(txq_ecc_req_wr);
      rsp_idx_q.push_back(idx);
    end

    // Answer the oldest request when it is due
    if (rsp_due_q.size() > 0 && rsp_due_q[0] == cycle) begin
      int idx;
      bit wr;
      void'(rsp_due_q.pop_front());
      wr = rsp_wr_q.pop_front();
      idx = rsp_idx_q.pop_front();
      ecc_rsp_valid = 1'b1;
      ecc_rsp_wr = wr;
      ecc_rsp_idx = 6'(idx);
      ecc_rsp_ok = rnd(100) < p_rsp_ok && !(refuse_reads && !wr) && !(wr && refuse_wr_mask[idx]);
      ecc_rsp_ready = force_rsp_ready ? force_rsp_ready_val : (rnd(2) == 0);
      ecc_rsp_line = 4'(rnd(16));
      if (ecc_rsp_ok) ecc_ok_count++;
      if (wr) begin
        m_wr_busy[idx] = 1'b0;
        if (ecc_rsp_ok) begin
          m_granted[idx] = 1'b1;
          m_wpin[idx] = 1'b1;
        end
      end else begin
        m_rd_busy[idx] = 1'b0;
        if (ecc_rsp_ok) begin
          m_pinned[idx] = 1'b1;
          m_line[idx] = ecc_rsp_line;
          if (ecc_rsp_ready) m_rd_ok[idx] = 1'b1;
        end
      end
    end

    // Fill lines now and then, and drop them on reallocation
    if (csr_ecc_en && !force_rsp_ready && rnd(6) == 0) ecc_line_full[rnd(16)] ^= 1'b1;
    for (int r = 0; r < rq_n; r++) begin
      if (rq_known[r] && m_pinned[r] && ecc_line_full[m_line[r]]) m_rd_ok[r] = 1'b1;
    end

    // Writes hold at most eight lines while they wait for their WR
    begin
      int pins;
      pins = 0;
      for (int w = 0; w < wq_n; w++) if (m_wpin[w]) pins++;
      check(pins <= 8, $sformatf("%0d lines held by waiting writes", pins));
      if (pins > max_wpin) max_wpin = pins;
    end

    // Only ECC fills inherit a deadline
    for (int r = 0; r < rq_n; r++) begin
      if (txq_rq_fill_due[r]) begin
        check(rq_known[r] && (rq_kind_of[r] == KIND_FILL || war_allow[r]),
              $sformatf("read entry %0d due but not an ECC fill", r));
        fill_due_seen++;
      end
    end
    if (inherit_mode && rnd(50) == 0) qos_rq_late = {32'(rnd(32'hffff_ffff)), 32'(rnd(32'hffff_ffff))};

    // An entry is ready only once its ECC line allows it
    check((txq_rq_ecc_wait & ~txq_rq_valid) == 64'h0, "ECC wait flag on a free read entry");
    for (int r = 0; r < rq_n; r++) begin
      if (rq_known[r] && !txq_rq_ecc_wait[r])
        check(m_rd_ok[r], $sformatf("read entry %0d does not wait for its check bytes", r));
      if (txq_rq_ready[r] && rq_known[r])
        check(m_rd_ok[r], $sformatf("read entry %0d ready before its check bytes are valid", r));
    end
    for (int w = 0; w < wq_n; w++) begin
      if (txq_wq_ready[w] && wq_known[w])
        check(m_granted[w], $sformatf("write entry %0d ready before its line grant", w));
    end
  endtask

  // Check row-hit flags against the bank model
  task automatic step_hit_check();
    /*verilator no_inline_task*/
    bit ok;
    ok = 1'b1;
    for (int r = 0; r < rq_n; r++) begin
      if (txq_rq_valid[r]) begin
        int rk;
        int bk;
        rk = txq_rq_rank[r];
        bk = txq_rq_bank[r*4+:4];
        if (txq_rq_hit[r] != (open_q[rk][bk] && open_row_q[rk][bk] == int'(txq_rq_row[r*18+:18]))) begin
          ok = 1'b0;
          if (failed < 4)
            $display("  read entry %0d rank %0d bank %0d row %0d hit %0d, bank open %0d row %0d",
                     r, rk, bk, txq_rq_row[r*18+:18], txq_rq_hit[r], open_q[rk][bk],
                     open_row_q[rk][bk]);
        end
      end
    end
    for (int w = 0; w < wq_n; w++) begin
      if (txq_wq_valid[w]) begin
        int rk;
        int bk;
        rk = txq_wq_rank[w];
        bk = txq_wq_bank[w*4+:4];
        if (txq_wq_hit[w] != (open_q[rk][bk] && open_row_q[rk][bk] == int'(txq_wq_row[w*18+:18]))) begin
          ok = 1'b0;
          if (failed < 4)
            $display("  write entry %0d rank %0d bank %0d row %0d hit %0d, bank open %0d row %0d",
                     w, rk, bk, txq_wq_row[w*18+:18], txq_wq_hit[w], open_q[rk][bk],
                     open_row_q[rk][bk]);
        end
      end
    end
    if (txq_rq_valid != 64'h0 || txq_wq_valid != 32'h0) check(ok, "row-hit flag");
  endtask

  // Finish copies after their delay
  task automatic step_copies();
    /*verilator no_inline_task*/
    axi_fwd_done = 1'b0;
    axi_merge_done = 1'b0;
    if (fwd_recent > 0) fwd_recent--;
    if (mrg_recent > 0) mrg_recent--;
    if (fwd_busy) begin
      fwd_timer--;
      if (fwd_timer == 0) begin
        check(wbl_used[fwd_wbl], "forward from a freed write line");
        check_read(fwd_rbl, 1, fwd_wbl);
        fwd_busy = 1'b0;
        fwd_recent = 3;
        axi_fwd_done = 1'b1;
      end
    end
    if (mrg_busy) begin
      mrg_timer--;
      if (mrg_timer == 0) begin
        check(wbl_used[mrg_src] && wbl_used[mrg_dst], "merge copy with a freed line");
        for (int i = 0; i < nbyte; i++) if (mrg_mask[i]) wbuf[mrg_dst][i] = wbuf[mrg_src][i];
        wbl_used[mrg_src] = 1'b0;
        mrg_busy = 1'b0;
        mrg_recent = 3;
        axi_merge_done = 1'b1;
      end
    end
  endtask

  // Bank check of stage 2, then the new stage-1 pick
  task automatic step_pick(output bit slot0_used);
    /*verilator no_inline_task*/
    bit issue;
    slot0_used = 1'b0;
    bnk_col_issue_valid = 1'b0;
    bnk_col_issue_wr = 1'b0;
    bnk_col_issue_idx = 6'h0;
    bnk_col_drop_valid = 1'b0;
    bnk_col_drop_wr = 1'b0;
    bnk_col_drop_idx = 6'h0;
    bnk_ev_valid = 2'b00;
    bnk_ev_code = 8'h0;
    bnk_ev_rank = 2'b00;
    bnk_ev_bank = 8'h0;
    bnk_ev_row = 36'h0;
    bnk_ev_ap = 2'b00;

    // Stage 2: final check and issue
    if (p2_valid) begin
      int rk;
      int bk;
      int row;
      if (p2_wr) begin
        rk = txq_wq_rank[p2_idx];
        bk = txq_wq_bank[p2_idx*4+:4];
        row = txq_wq_row[p2_idx*18+:18];
        check(txq_wq_valid[p2_idx], "picked write entry vanished");
        issue = !txq_wq_lock[p2_idx] && !p2_drop;
        if (txq_wq_lock[p2_idx]) drop_lock_count++;
      end else begin
        rk = txq_rq_rank[p2_idx];
        bk = txq_rq_bank[p2_idx*4+:4];
        row = txq_rq_row[p2_idx*18+:18];
        check(txq_rq_valid[p2_idx], "picked read entry vanished");
        issue = !p2_drop;
      end
      // Scripted picks ignore the row state
      if (!script_mode && (!open_q[rk][bk] || open_row_q[rk][bk] != row)) issue = 1'b0;
      if (issue) begin
        bnk_col_issue_valid = 1'b1;
        bnk_col_issue_wr = p2_wr;
        bnk_col_issue_idx = 6'(p2_idx);
        if (p2_wr) begin
          int line;
          line = wq_line_of[p2_idx];
          check(wq_known[p2_idx] && wbl_used[p2_buf], "write issue without a live line");
          check(p2_buf == wq_wbl_of[p2_idx] && p2_mask == wq_mask_of[p2_idx],
                "write issued with a stale line or mask");

          // Compare the sent bytes with the entry's inserted versions
          check(!(mrg_busy && mrg_dst == p2_buf),
                $sformatf("write entry %0d issued while a merge copy into its line runs", p2_idx));
          begin
            int bad;
            bad = -1;
            for (int i = 0; i < nbyte; i++)
              if (p2_mask[i] && wbuf[p2_buf][i] != wq_expect[p2_idx][i] && bad < 0) bad = i;
            check(bad < 0, $sformatf("write entry %0d sends byte %0d as version %0d, expected %0d",
                                     p2_idx, bad, (bad < 0) ? 0 : wbuf[p2_buf][bad],
                                     (bad < 0) ? 0 : wq_expect[p2_idx][bad]));
          end
          for (int i = 0; i < nbyte; i++) if (p2_mask[i]) dram[line][i] = wbuf[p2_buf][i];
          wbl_used[p2_buf] = 1'b0;
          retire_write(p2_idx);
          check(m_granted[p2_idx], $sformatf("write entry %0d issued without its ECC line", p2_idx));
          check(!wq_rmw_pend[p2_idx], $sformatf("write entry %0d issued before its RMW merge", p2_idx));
          m_wpin[p2_idx] = 1'b0;
          live_serial.delete(wq_serial_of[p2_idx]);
          wq_known[p2_idx] = 1'b0;
          wr_issue_count++;
        end else begin
          check(rq_known[p2_idx] && rq_rbl_of[p2_idx] == p2_buf, "read issue bookkeeping");
          if (rq_fill_parent[p2_idx] >= 0) begin
            int parent;
            int bad;
            parent = rq_fill_parent[p2_idx];
            bad = -1;
            for (int i = 0; i < access_bytes(); i++)
              if (!wq_mask_of[parent][i] && dram[rq_mline[p2_idx]][i] != wq_prior[parent][i] && bad < 0)
                bad = i;
            check(bad < 0, $sformatf("RMW fill of write entry %0d reads byte %0d as version %0d, expected %0d",
                                     parent, bad, (bad < 0) ? 0 : dram[rq_mline[p2_idx]][bad],
                                     (bad < 0) ? 0 : wq_prior[parent][bad]));
            for (int i = 0; i < nbyte; i++) rmw_snap[parent][i] = dram[rq_mline[p2_idx]][i];
            rmw_parent_q.push_back(parent);
            rmw_due_q.push_back(cycle + 2 + rnd(6));
          end else begin
            check_read(p2_buf, 0, rd_line[p2_buf]);
          end
          check(m_rd_ok[p2_idx], $sformatf("read entry %0d issued before its check bytes", p2_idx));
          rq_known[p2_idx] = 1'b0;
          rd_issue_cycle = cycle;
          rd_issue_idx = p2_idx;
        end
        if (!script_mode && rnd(8) == 0 && open_q[rk][bk]) begin
          bnk_ev_valid[0] = 1'b1;
          bnk_ev_code[3:0] = p2_wr ? 4'd3 : 4'd2;
          bnk_ev_rank[0] = 1'(rk);
          bnk_ev_bank[3:0] = 4'(bk);
          bnk_ev_ap[0] = 1'b1;
          slot0_used = 1'b1;
        end
      end else begin
        bnk_col_drop_valid = 1'b1;
        bnk_col_drop_wr = p2_wr;
        bnk_col_drop_idx = 6'(p2_idx);
      end
    end

    // Busy marks for this cycle
    sch_rq_busy = 64'h0;
    sch_wq_busy = 32'h0;
    if (p1_valid) begin
      if (p1_wr) sch_wq_busy[p1_idx] = 1'b1;
      else sch_rq_busy[p1_idx] = 1'b1;
    end
    if (p2_valid) begin
      if (p2_wr) sch_wq_busy[p2_idx] = 1'b1;
      else sch_rq_busy[p2_idx] = 1'b1;
    end

    // Advance the pipeline
    p2_valid = p1_valid;
    p2_wr = p1_wr;
    p2_idx = p1_idx;
    p2_drop = p1_drop;
    p2_buf = p1_buf;
    p2_mask = p1_mask;
    p1_valid = 1'b0;

    // Stage 1: pick from the registered entry state
    if (force_pick) begin
      force_pick = 1'b0;
      if (force_pick_wr ? (txq_wq_ready[force_pick_idx] && !sch_wq_busy[force_pick_idx])
                        : (txq_rq_ready[force_pick_idx] && !sch_rq_busy[force_pick_idx])) begin
        p1_valid = 1'b1;
        p1_wr = force_pick_wr;
        p1_idx = force_pick_idx;
        p1_drop = force_pick_drop;
      end else begin
        force_pick_missed = 1'b1;
      end
    end else if (pick_en) begin
      int cand[$];
      for (int r = 0; r < rq_n; r++)
        if (txq_rq_ready[r] && txq_rq_hit[r] && !sch_rq_busy[r]) cand.push_back(r);
      for (int w = 0; w < wq_n; w++)
        if (txq_wq_ready[w] && txq_wq_hit[w] && !sch_wq_busy[w]) cand.push_back(RQ_N + w);
      if (cand.size() > 0 && rnd(4) != 0) begin
        int c;
        c = cand[rnd(cand.size())];
        p1_valid = 1'b1;
        p1_wr = c >= RQ_N;
        p1_idx = p1_wr ? c - RQ_N : c;
        p1_drop = rnd(6) == 0;
      end
    end
    if (p1_valid) begin
      p1_buf = p1_wr ? int'(txq_wq_wbl[p1_idx*7+:7]) : int'(txq_rq_rbl[p1_idx*7+:7]);
      p1_mask = p1_wr ? txq_wq_mask[p1_idx*64+:64] : 64'h0;
    end
  endtask

  // Row commands for banks with waiting entries
  task automatic step_rows(input bit slot0_used);
    /*verilator no_inline_task*/
    int rk;
    int bk;
    if (rows_en && rnd(3) == 0) begin
      rk = rnd(2);
      bk = rnd(2);
      if (rnd(300) == 0) begin
        bnk_ev_valid[1] = 1'b1;
        bnk_ev_code[7:4] = rnd(2) != 0 ? 4'd6 : 4'd7;
        bnk_ev_rank[1] = 1'(rk);
      end else if (!open_q[rk][bk]) begin
        int want;
        want = -1;
        for (int r = 0; r < rq_n && want < 0; r++)
          if (txq_rq_valid[r] && txq_rq_rank[r] == 1'(rk) && txq_rq_bank[r*4+:4] == 4'(bk))
            want = txq_rq_row[r*18+:18];
        for (int w = 0; w < wq_n && want < 0; w++)
          if (txq_wq_valid[w] && txq_wq_rank[w] == 1'(rk) && txq_wq_bank[w*4+:4] == 4'(bk))
            want = txq_wq_row[w*18+:18];
        if (want < 0 && rnd(4) == 0) want = rnd(4);
        if (want >= 0) begin
          bnk_ev_valid[1] = 1'b1;
          bnk_ev_code[7:4] = 4'd1;
          bnk_ev_rank[1] = 1'(rk);
          bnk_ev_bank[7:4] = 4'(bk);
          bnk_ev_row[35:18] = 18'(want);
        end
      end else begin
        bit need;
        bit serve;
        need = 1'b0;
        serve = 1'b0;
        for (int r = 0; r < rq_n; r++) begin
          if (txq_rq_valid[r] && txq_rq_rank[r] == 1'(rk) && txq_rq_bank[r*4+:4] == 4'(bk)) begin
            if (int'(txq_rq_row[r*18+:18]) == open_row_q[rk][bk]) serve = 1'b1;
            else need = 1'b1;
          end
        end
        for (int w = 0; w < wq_n; w++) begin
          if (txq_wq_valid[w] && txq_wq_rank[w] == 1'(rk) && txq_wq_bank[w*4+:4] == 4'(bk)) begin
            if (int'(txq_wq_row[w*18+:18]) == open_row_q[rk][bk]) serve = 1'b1;
            else need = 1'b1;
          end
        end
        if ((need && (!serve || rnd(8) == 0)) || rnd(40) == 0) begin
          bnk_ev_valid[1] = 1'b1;
          bnk_ev_code[7:4] = 4'd5;
          bnk_ev_rank[1] = 1'(rk);
          bnk_ev_bank[7:4] = 4'(bk);
        end
      end
      if (slot0_used && bnk_ev_bank[3:0] == bnk_ev_bank[7:4] && bnk_ev_rank[0] == bnk_ev_rank[1])
        bnk_ev_valid[1] = 1'b0;
    end
  endtask

  // Apply this cycle's events to the bank model
  task automatic apply_events();
    /*verilator no_inline_task*/
    for (int s = 0; s < nrank; s++) begin
      if (bnk_ev_valid[s]) begin
        int rk;
        int bk;
        int code;
        rk = bnk_ev_rank[s];
        bk = bnk_ev_bank[s*4+:4];
        code = bnk_ev_code[s*4+:4];
        case (code)
          1: begin
            open_q[rk][bk] = 1'b1;
            open_row_q[rk][bk] = bnk_ev_row[s*18+:18];
          end
          5: open_q[rk][bk] = 1'b0;
          2, 3, 4: if (bnk_ev_ap[s]) open_q[rk][bk] = 1'b0;
          6, 7: for (int b = 0; b < nbank; b++) open_q[rk][b] = 1'b0;
          default: ;
        endcase
      end
    end
  endtask

  // Drive the open-bank state as of the end of the previous cycle
  task automatic drive_open();
    /*verilator no_inline_task*/
    for (int rk = 0; rk < nrank; rk++) begin
      for (int bk = 0; bk < nbank; bk++) begin
        bnk_open[rk*16+bk] = open_q[rk][bk];
        bnk_open_row[(rk*16+bk)*18+:18] = 18'(open_row_q[rk][bk]);
      end
    end
  endtask

  // Keep the ECC-on read admission margin (more than 4 free read entries) in RMW phases. Reads pass
  // a sub-word write that waits at insert, and the write's fill still needs an entry when it goes.
  function automatic int rd_credit_floor();
    rd_credit_floor = rmw_mode ? 4 : 0;
  endfunction

  // Move a held write out of the insert register, and bring it back
  task automatic save_hold();
    /*verilator no_inline_task*/
    hold_valid = 1'b1;
    hold_wait = held_wait;
    hold_retry = !held_wait_valid ||
        (bnk_col_issue_valid && bnk_col_issue_wr && int'(bnk_col_issue_idx[4:0]) == held_wait);
    hold_line = wr_pend_line;
    hold_wbl = wr_pend_wbl;
    hold_src = wr_pend_src;
    hold_class = wr_pend_class;
    hold_rmw = wr_pend_rmw;
    hold_mask = wr_pend_mask;
    hold_port = qos_wr_ins_port;
    wr_pend = 1'b0;
    hold_moves++;
  endtask

  task automatic restore_hold();
    /*verilator no_inline_task*/
    hold_valid = 1'b0;
    hold_from = 1'b1;
    wr_pend = 1'b1;
    wr_pend_line = hold_line;
    wr_pend_wbl = hold_wbl;
    wr_pend_src = hold_src;
    wr_pend_class = hold_class;
    wr_pend_rmw = hold_rmw;
    wr_pend_mask = hold_mask;
    qos_wr_ins_valid = 1'b1;
    qos_wr_ins_src = 2'(hold_src);
    qos_wr_ins_port = 3'(hold_port);
    qos_wr_ins_class = 2'(hold_class);
    qos_wr_ins_laddr = line_laddr(hold_line);
    qos_wr_ins_rank = line_rank(hold_line);
    qos_wr_ins_bank = line_bank(hold_line);
    qos_wr_ins_row = line_row(hold_line);
    qos_wr_ins_col = 6'(hold_line);
    qos_wr_ins_wbl = 7'(hold_wbl);
    qos_wr_ins_mask = hold_mask;
    qos_wr_ins_rmw = hold_rmw;
  endtask

  // Offer new inserts
  task automatic step_inserts();
    /*verilator no_inline_task*/
    qos_wr_ins_line_held = line_hold_req;
    if (!rd_pend) begin
      qos_rd_ins_valid = 1'b0;
      if (script_mode) begin
        if (script_rd_q.size() > 0 && rd_credit > 0) make_read(script_rd_q.pop_front());
      end else if (rnd(100) < p_rd && rd_credit > rd_credit_floor() && find_free(1'b0) >= 0) begin
        make_read(rnd(rand_lines));
      end
    end
    if (!wr_pend && hold_valid && hold_retry) begin
      restore_hold();
    end else if (!wr_pend) begin
      qos_wr_ins_valid = 1'b0;
      if (script_mode) begin
        if (script_wr_q.size() > 0 && wr_credit > 0)
          make_write(script_wr_q.pop_front(), script_wr_mask_q.pop_front());
      end else if (rnd(100) < p_wr && wr_credit > 0 && find_free(1'b1) >= 0) begin
        bit [63:0] m;
        m = pick_mask();
        if (rmw_mode && part_word(m) && rd_credit <= 2) m = csr_bl32 ? {64{1'b1}} : {32'h0, 32'hffff_ffff};
        make_write(rnd(rand_lines), m);
      end
    end
  endtask

  // Sample the handshakes, then apply accepted inserts to the reference in insert order
  task automatic step_accept();
    /*verilator no_inline_task*/
    bit same_line;
    acc_rd = 1'b0;
    acc_wr = 1'b0;
    acc_wr_rmw = 1'b0;
    same_line = qos_rd_ins_valid && qos_wr_ins_valid && rd_pend_line == wr_pend_line;

    // Hold causes
    if (qos_rd_ins_valid && !txq_rd_ins_ready) begin
      hold_rd_count++;
      check(fwd_busy || fwd_recent > 0 || txq_fwd_valid || (qos_wr_ins_valid && qos_wr_ins_rmw),
            "read insert held without a forward or a sub-word write");
      check(fwd_busy || fwd_recent > 0 || txq_fwd_valid ||
                !(qos_wr_ins_valid && qos_wr_ins_rmw && write_waits_line(wr_pend_line)),
            "read insert held behind a sub-word write that waits for its line");
    end

    // Count reads that pass a sub-word write waiting for its line
    if (qos_rd_ins_valid && txq_rd_ins_ready && qos_wr_ins_valid && qos_wr_ins_rmw &&
        write_waits_line(wr_pend_line)) begin
      rmw_pass_count++;
    end
    if (qos_wr_ins_valid && !txq_wr_ins_ready) begin
      hold_wr_count++;
      check(same_line || qos_wr_ins_line_held || line_read_waits(wr_pend_line) || write_waits_line(wr_pend_line) || mrg_busy ||
                mrg_recent > 0 ||
                (wr_pend_rmw && $countones(txq_rq_valid) >= RQ_N - 1) ||
                (wr_pend_rmw && qos_rd_ins_valid && qos_rd_ins_kind == 2'd2),
            "write insert held without cause");
    end
    if (qos_wr_ins_valid && txq_wr_ins_ready) begin
      check((!same_line || wr_pend_rmw) && !line_read_waits_write(wr_pend_line),
            "write accepted while a read of its line waits");
    end

    // Read goes first within a cycle
    if (qos_rd_ins_valid && txq_rd_ins_ready) begin
      acc_rd = 1'b1;
      acc_rd_rbl = rd_pend_rbl;
      acc_rd_line = rd_pend_line;
      acc_rd_port = qos_rd_ins_port;
      acc_rd_kind = rd_pend_kind;
      acc_rd_class = rd_pend_class;
      rd_line[rd_pend_rbl] = rd_pend_line;
      for (int i = 0; i < nbyte; i++) rd_expect[rd_pend_rbl][i] = ref_mem[rd_pend_line][i];
      rd_pend = 1'b0;
      rd_credit--;
      rd_ins_count++;
      rd_accepted_cycle = cycle;
    end
    if (qos_wr_ins_valid && txq_wr_ins_ready) begin
      acc_wr = 1'b1;
      acc_wr_wbl = wr_pend_wbl;
      acc_wr_line = wr_pend_line;
      acc_wr_port = qos_wr_ins_port;
      acc_wr_src = wr_pend_src;
      acc_wr_mask = wr_pend_mask;
      acc_wr_rmw = wr_pend_rmw;
      acc_wr_class = wr_pend_class;
      for (int i = 0; i < nbyte; i++) acc_wr_prior[i] = ref_mem[wr_pend_line][i];
      if (wr_pend_rmw) rd_credit--;
      for (int i = 0; i < nbyte; i++)
        if (wr_pend_mask[i]) ref_mem[wr_pend_line][i] = version_of(wr_pend_wbl, i);
      wr_pend = 1'b0;
      wr_credit--;
      wr_ins_count++;
      if (wr_pend_src == SRC_PORT) port_wr_ins_count++;
      wr_accepted_cycle = cycle;
      hold_from = 1'b0;
    end

    // Follow the write hold of the insert arbiter
    if (hold_valid && bnk_col_issue_valid && bnk_col_issue_wr && int'(bnk_col_issue_idx[4:0]) == hold_wait) begin
      hold_retry = 1'b1;
    end
    if (hold_model && wr_pend && held_seen && !txq_wr_ins_ready && wr_pend_src == SRC_PORT) begin
      save_hold();
      held_seen = 1'b0;
    end else begin
      held_seen = hold_model && wr_pend && txq_wr_ins_held;
    end
    held_wait_valid = txq_wr_ins_wait_valid;
    held_wait = txq_wr_ins_wait_idx;
    qos_wr_hold_busy = hold_valid || (wr_pend && hold_from);
  endtask

  function automatic int version_of(input int b, input int i);
    version_of = wbuf[b][i];
  endfunction

  // One testbench cycle
  task automatic tb_cycle();
    /*verilator no_inline_task*/
    bit slot0_used;
    @(posedge clk);
    #1;
    cycle++;
    step_copies();
    step_reports();
    step_rmw();
    step_ecc();
    step_hit_check();
    drive_open();
    step_pick(slot0_used);
    step_rows(slot0_used);
    apply_events();
    step_inserts();
    #1;
    step_accept();
  endtask

  task automatic run_cycles(input int n);
    /*verilator no_inline_task*/
    repeat (n) tb_cycle();
  endtask

  // Wait until everything has drained
  task automatic drain(input string name);
    /*verilator no_inline_task*/
    int n;
    n = 0;
    script_mode = 1'b0;
    pick_en = 1'b1;
    rows_en = 1'b1;
    p_rd = 0;
    p_wr = 0;
    while ((rd_pend || wr_pend || txq_rq_valid != 64'h0 || txq_wq_valid != 32'h0 || fwd_busy ||
            mrg_busy || !txq_rq_empty || !txq_wq_empty || p1_valid || p2_valid ||
            rd_credit + rd_rel_seen != RQ_N || wr_credit + wr_rel_seen != WQ_N) && n < DRAIN_LIMIT) begin
      tb_cycle();
      n++;
    end
    check(n < DRAIN_LIMIT, $sformatf("%s: queues did not drain (deadlock)", name));
    tb_cycle();
    check(rd_credit == RQ_N && wr_credit == WQ_N,
          $sformatf("%s: credits %0d/%0d after drain", name, rd_credit, wr_credit));
    for (int b = 0; b < nbuf; b++) begin
      check(!wbl_used[b], $sformatf("%s: write line %0d never freed", name, b));
      check(!rbl_used[b], $sformatf("%s: read %0d never answered", name, b));
    end
    for (int l = 0; l < nline; l++) begin
      bit ok;
      ok = 1'b1;
      for (int i = 0; i < nbyte; i++) if (dram[l][i] != ref_mem[l][i]) ok = 1'b0;
      check(ok, $sformatf("%s: line %0d holds the wrong final data", name, l));
      check(line_writes[l].size() == 0, $sformatf("%s: line %0d write order list", name, l));
    end
    check(txq_rank_pending == 2'b00 && !txq_rd_dep_wr && txq_wq_blocks_rd == 32'h0,
          $sformatf("%s: summary flags after drain", name));
    $display("[%0d] %s drained after %0d cycles: %0d reads (%0d forwarded), %0d writes (%0d copy merges, %0d adopted), %0d lock drops, holds rd %0d wr %0d; %0d passed, %0d failed",
             cycle, name, n, rd_ins_count, fwd_count, wr_ins_count, merge_count, adopt_count,
             drop_lock_count, hold_rd_count, hold_wr_count, passed, failed);
  endtask

  // Scripted helpers
  task automatic wait_accept_wr(input int line, input bit [63:0] mask);
    /*verilator no_inline_task*/
    int n;
    n = 0;
    script_wr_q.push_back(line);
    script_wr_mask_q.push_back(mask);
    while ((script_wr_q.size() > 0 || wr_pend) && n < 200) begin
      tb_cycle();
      n++;
    end
    tb_cycle();
    check(n < 200, "scripted write never accepted");
  endtask

  task automatic wait_accept_rd(input int line);
    /*verilator no_inline_task*/
    int n;
    n = 0;
    script_rd_q.push_back(line);
    while ((script_rd_q.size() > 0 || rd_pend) && n < 200) begin
      tb_cycle();
      n++;
    end
    tb_cycle();
    check(n < 200, "scripted read never accepted");
  endtask

  task automatic pick_now(input bit is_wr, input int idx, input bit drop);
    /*verilator no_inline_task*/
    force_pick = 1'b1;
    force_pick_wr = is_wr;
    force_pick_idx = idx;
    force_pick_drop = drop;
    force_pick_missed = 1'b0;
  endtask

  // Directed: merge, forward and pick on one entry in every cycle order
  task automatic directed_orders();
    /*verilator no_inline_task*/
    for (int kind = 0; kind < 5; kind++) begin
      for (int offset = -3; offset <= 4; offset++) begin
        int target;
        script_mode = 1'b1;
        pick_en = 1'b0;
        copy_delay_max = 5;
        wait_accept_wr(3, {64{1'b1}});
        target = last_wr_alloc_idx;
        run_cycles(2);
        for (int t = -3; t <= 5; t++) begin
          if (t == 0) begin
            if (kind < 3) pick_now(1'b1, target, 1'b0);
            else script_rd_q.push_back(3);
          end
          if (t == offset) begin
            case (kind)
              0, 3: begin
                script_wr_q.push_back(3);
                script_wr_mask_q.push_back(64'h0000_0000_0000_00f0);
              end
              1, 4: begin
                script_wr_q.push_back(3);
                script_wr_mask_q.push_back({64{1'b1}});
              end
              default: script_rd_q.push_back(3);
            endcase
          end
          tb_cycle();
        end
        drain($sformatf("order kind %0d offset %0d", kind, offset));
      end
    end
  endtask

  // Directed: W4 must merge only into the youngest write of the line
  task automatic directed_youngest();
    /*verilator no_inline_task*/
    int w1;
    int w2;
    int w1_wbl;
    $display("[%0d] directed: merge only into the youngest write", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    copy_delay_max = 1;
    wait_accept_wr(5, 64'h0000_0000_0000_000f);
    w1 = last_wr_alloc_idx;
    w1_wbl = wq_wbl_of[w1];
    run_cycles(2);
    pick_now(1'b1, w1, 1'b1);
    tb_cycle();
    script_wr_q.push_back(5);
    script_wr_mask_q.push_back(64'h0000_0000_0000_00f0);
    run_cycles(2);
    check(!last_wr_merged && last_wr_alloc_idx != w1, "W2 must become a new entry behind busy W1");
    check(!force_pick_missed, "W1 pick");
    w2 = last_wr_alloc_idx;
    copy_delay_fixed = 12;
    run_cycles(2);
    wait_accept_wr(5, 64'h0000_0000_0000_0f00);
    check(last_wr_merged && mrg_busy && mrg_dst == wq_wbl_of[w2], "W3 must merge into W2");
    wait_accept_wr(5, 64'h0000_0000_0000_f000);
    check(!last_wr_merged && last_wr_alloc_idx != w1 && last_wr_alloc_idx != w2,
          "W4 must become a new entry, not merge into W1");
    check(wq_wbl_of[w1] == w1_wbl && wq_mask_of[w1] == 64'hf, "W1 must be untouched");
    copy_delay_fixed = 0;
    drain("youngest merge");
  endtask

  // Directed: three writes to one byte on consecutive cycles, then a read of it
  task automatic txq_insert_back_to_back();
    /*verilator no_inline_task*/
    for (int variant = 0; variant < 3; variant++) begin
      for (int rd_gap = 1; rd_gap <= 2; rd_gap++) begin
        bit [63:0] masks[3];
        int accepted[3];
        int count;
        int merges;
        int adopts;
        int n;
        int third_version;
        int rbl;
        masks[0] = (variant == 1) ? 64'h3 : 64'h1;
        masks[1] = (variant == 2) ? 64'h3 : 64'h1;
        masks[2] = 64'h1;
        $display("[%0d] txq_insert_back_to_back: masks %0h %0h %0h, read %0d cycles after the third",
                 cycle, masks[0], masks[1], masks[2], rd_gap);
        script_mode = 1'b1;
        pick_en = 1'b0;
        copy_delay_max = 3;
        merges = merge_count;
        adopts = adopt_count;

        // Offer the writes back to back
        for (int k = 0; k < 3; k++) begin
          script_wr_q.push_back(20);
          script_wr_mask_q.push_back(masks[k]);
        end
        count = 0;
        n = 0;
        while (count < 3 && n < 50) begin
          tb_cycle();
          n++;
          if (wr_ins_count != 0 && wr_accepted_cycle == cycle) begin
            accepted[count] = cycle;
            count++;
          end
        end
        check(count == 3, "txq_insert_back_to_back: writes not accepted");
        check(count == 3 && accepted[1] == accepted[0] + 1 && accepted[2] == accepted[1] + 1,
              "txq_insert_back_to_back: writes not accepted on consecutive cycles");
        third_version = version;

        // Offer the read after the third write
        run_cycles(rd_gap - 1);
        script_rd_q.push_back(20);
        tb_cycle();
        check(!rd_pend && rd_accepted_cycle == cycle, "txq_insert_back_to_back: read held");
        rbl = acc_rd_rbl;
        check(rd_expect[rbl][0] == third_version,
              $sformatf("txq_insert_back_to_back: read expects version %0d, third write is %0d",
                        rd_expect[rbl][0], third_version));
        run_cycles(4);
        $display("[%0d] txq_insert_back_to_back: %0d copy merges, %0d adopted, read %0s", cycle,
                 merge_count - merges, adopt_count - adopts, last_rd_fwd ? "forwarded" : "queued");
        drain($sformatf("txq_insert_back_to_back variant %0d gap %0d", variant, rd_gap));
        check(dram[20][0] == third_version,
              $sformatf("txq_insert_back_to_back: DRAM byte 0 is version %0d, expected %0d",
                        dram[20][0], third_version));
      end
    end
  endtask

  // Directed: a read of the line issues in the cycle in which a write is inserted
  task automatic txq_confirm_same_cycle();
    /*verilator no_inline_task*/
    for (int offset = -1; offset <= 1; offset++) begin
      int r1;
      int w1;
      int pick_cycle;
      $display("[%0d] txq_confirm_same_cycle: write inserted %0d cycles after the read issue",
               cycle, offset);
      script_mode = 1'b1;
      pick_en = 1'b0;
      copy_delay_max = 3;
      wait_accept_rd(22);
      check(!last_rd_fwd && txq_rq_ready[last_rd_alloc_idx],
            "txq_confirm_same_cycle: first read not ready");
      r1 = last_rd_alloc_idx;

      // Pick the read, then offer the write relative to its issue
      pick_now(1'b0, r1, 1'b0);
      pick_cycle = cycle + 1;
      run_cycles(2 + offset);
      script_wr_q.push_back(22);
      script_wr_mask_q.push_back(64'h0000_0000_0000_00ff);
      tb_cycle();
      if (offset < 0) tb_cycle();
      check(!force_pick_missed && rd_issue_idx == r1 && rd_issue_cycle == pick_cycle + 2,
            "txq_confirm_same_cycle: read did not issue two cycles after its pick");
      check(!wr_pend && wr_accepted_cycle == pick_cycle + 2 + offset,
            $sformatf("txq_confirm_same_cycle: write accepted in cycle %0d, offered in %0d",
                      wr_accepted_cycle, pick_cycle + 2 + offset));
      tb_cycle();
      w1 = last_wr_alloc_idx;
      check(!last_wr_merged && wq_known[w1] && wq_line_of[w1] == 22,
            "txq_confirm_same_cycle: write did not become an entry");

      // Check that the issued read does not hold the write
      check(txq_wq_ready[w1] && !txq_wq_lock[w1],
            $sformatf("txq_confirm_same_cycle: write entry %0d not ready after the read issued", w1));

      // Queue a second read behind the write
      wait_accept_rd(22);
      check(!last_rd_fwd && !txq_rq_ready[last_rd_alloc_idx],
            "txq_confirm_same_cycle: second read must wait for the write");
      drain($sformatf("txq_confirm_same_cycle offset %0d", offset));
    end
  endtask

  // Directed: a merge into an entry in the cycles around its stage-one pick
  task automatic txq_pick_merge_race();
    /*verilator no_inline_task*/
    for (int delay = 1; delay <= 4; delay += 3) begin
      for (int offset = -2; offset <= 2; offset++) begin
        int target;
        int merge_cycle;
        int merges;
        int issues;
        int drops;
        bit merged;
        string merge_text;
        string pick_text;
        script_mode = 1'b1;
        pick_en = 1'b0;
        copy_delay_fixed = delay;
        wait_accept_wr(24, 64'h0000_0000_0000_0001);
        target = last_wr_alloc_idx;
        run_cycles(2);
        merges = merge_count;
        issues = wr_issue_count;
        drops = drop_lock_count;
        merged = 1'b0;
        merge_cycle = 0;

        // Offer the merging write at t = 0 and pick the target at t = offset
        for (int t = -3; t <= 6; t++) begin
          if (t == offset) pick_now(1'b1, target, 1'b0);
          if (t == 0) begin
            script_wr_q.push_back(24);
            script_wr_mask_q.push_back(64'h0000_0000_0000_0002);
            merge_cycle = cycle + 1;
          end
          tb_cycle();
          if (t == 1) merged = merge_count != merges;
        end
        check(wr_accepted_cycle == merge_cycle, "txq_pick_merge_race: write not accepted at once");
        merge_text = merged ? "merged" : "new entry";
        pick_text = force_pick_missed ? "refused" : "taken";
        $display("[%0d] txq_pick_merge_race: copy %0d, pick at %0d: %s, pick %s, %0d WR, %0d lock drops",
                 cycle, delay, offset, merge_text, pick_text, wr_issue_count - issues,
                 drop_lock_count - drops);
        copy_delay_fixed = 0;
        drain($sformatf("txq_pick_merge_race copy %0d offset %0d", delay, offset));
      end
    end
  endtask

  // Directed: both queues full
  task automatic directed_full();
    /*verilator no_inline_task*/
    $display("[%0d] directed: queues full", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    rows_en = 1'b0;
    for (int i = 0; i < wq_n; i++) begin
      script_wr_q.push_back(64 + i);
      script_wr_mask_q.push_back(64'h0000_0000_ffff_0000);
    end
    for (int i = 0; i < rq_n; i++) script_rd_q.push_back(128 + i);
    run_cycles(RQ_N + 8);
    check(txq_wq_valid == 32'hffff_ffff && txq_rq_valid == {64{1'b1}}, "queues not full");
    check(rd_credit == 0 && wr_credit == 0, "credits not used up");
    check(txq_wq_ready == 32'hffff_ffff && txq_rq_ready == {64{1'b1}}, "independent entries ready");
    script_wr_q.push_back(64);
    script_wr_mask_q.push_back(64'h0000_0000_0000_ffff);
    run_cycles(4);
    check(script_wr_q.size() == 1, "insert offered without a credit");
    script_wr_q.delete();
    script_wr_mask_q.delete();
    drain("queues full");
  endtask

  // Directed: hold rule and forward hold
  task automatic directed_hold();
    /*verilator no_inline_task*/
    int w1;
    int held;
    $display("[%0d] directed: hold rule", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    copy_delay_max = 1;
    wait_accept_wr(9, 64'h0000_0000_00ff_ff00);
    w1 = last_wr_alloc_idx;
    wait_accept_rd(9);
    check(!last_rd_fwd && !txq_rq_ready[last_rd_alloc_idx], "read must wait for the partial write");
    check(txq_rd_dep_wr && txq_wq_blocks_rd[w1], "dependency flags");
    script_wr_q.push_back(9);
    script_wr_mask_q.push_back({64{1'b1}});
    held = 0;
    for (int i = 0; i < 10; i++) begin
      tb_cycle();
      if (wr_pend && qos_wr_ins_valid && !txq_wr_ins_ready) held++;
    end
    check(held == 10 && wr_pend, "write must be held while a read of its line waits");
    pick_now(1'b1, w1, 1'b0);
    run_cycles(12);
    check(!force_pick_missed, "W1 pick");
    check(!wr_pend && script_wr_q.size() == 0, "held write must enter after the blocking write");

    // Forward, then a second read on a locked line, then a read held for the copy slot
    drain("hold rule");
    script_mode = 1'b1;
    pick_en = 1'b0;
    copy_delay_fixed = 10;
    wait_accept_wr(11, {64{1'b1}});
    wait_accept_wr(13, {64{1'b1}});
    run_cycles(2);
    wait_accept_rd(11);
    check(last_rd_fwd, "covering write must forward");
    wait_accept_rd(11);
    check(!last_rd_fwd, "read must not forward from a locked write");
    script_rd_q.push_back(13);
    run_cycles(3);
    check(rd_pend && !txq_rd_ins_ready, "second forward must be held");
    copy_delay_fixed = 0;
    drain("forward hold");
  endtask

  // Directed: a write that the arbiter holds behind a held write of its line is neither taken nor
  // merged, is reported held, and a sub-word one takes no fill and leaves the read insert free
  task automatic directed_line_held();
    int held;
    int reads;
    $display("[%0d] directed: write held behind a held write of its line", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    wait_accept_wr(21, {64{1'b1}});
    line_hold_req = 1'b1;
    script_wr_q.push_back(21);
    script_wr_mask_q.push_back({64{1'b1}});
    held = 0;
    for (int i = 0; i < 10; i++) begin
      tb_cycle();
      if (wr_pend && qos_wr_ins_valid && !txq_wr_ins_ready && txq_wr_ins_held && !txq_mrg_valid) held++;
    end
    check(held == 10 && wr_pend, "write held behind a held write of its line must not merge");
    line_hold_req = 1'b0;
    run_cycles(4);
    check(!wr_pend, "write merges once the arbiter lets it go");
    drain("line hold, merge");
    if (csr_ecc_en) begin
      script_mode = 1'b1;
      pick_en = 1'b0;
      line_hold_req = 1'b1;
      script_wr_q.push_back(23);
      script_wr_mask_q.push_back(64'h0000_0000_0000_0f00);
      reads = rd_ins_count;
      for (int i = 0; i < 4; i++) script_rd_q.push_back(25 + 2 * i);
      held = 0;
      for (int i = 0; i < 12; i++) begin
        tb_cycle();
        if (wr_pend && qos_wr_ins_valid && !txq_wr_ins_ready && txq_wr_ins_held) held++;
      end
      check(held == 12 && wr_pend, "sub-word write held behind a held write of its line");
      check(rd_ins_count == reads + 4, "reads go in past a sub-word write held for its line");
      line_hold_req = 1'b0;
      run_cycles(6);
      check(!wr_pend, "sub-word write goes in once the arbiter lets it go");
      drain("line hold, sub-word write");
    end
  endtask

  // Directed, ECC on: real-time reads refused on every try do not starve the writes' requests
  task automatic directed_rt_retry();
    /*verilator no_inline_task*/
    int granted;
    $display("[%0d] directed: ECC on, refused real-time reads beside waiting writes", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    p_rsp_ok = 100;
    refuse_reads = 1'b1;
    force_rd_class = 2;
    for (int i = 0; i < 6; i++) script_rd_q.push_back(56 + i);
    for (int i = 0; i < 6; i++) begin
      script_wr_q.push_back(50 + i);
      script_wr_mask_q.push_back(csr_bl32 ? {64{1'b1}} : {32'h0, 32'hffff_ffff});
    end
    run_cycles(60);
    granted = 0;
    for (int w = 0; w < wq_n; w++) if (wq_known[w] && m_wpin[w]) granted++;
    check(granted == 6, $sformatf("writes granted beside retrying real-time reads: %0d of 6", granted));
    refuse_reads = 1'b0;
    force_rd_class = -1;
    p_rsp_ok = 75;
    drain("real-time retry");
  endtask

  // Directed, ECC on: a second write to a line waits at insert for the first one's WR
  task automatic directed_chain_hold();
    /*verilator no_inline_task*/
    int w1;
    int held;
    int n;
    $display("[%0d] directed: ECC on, one unissued write per line", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    p_rsp_ok = 100;
    rmw_mode = 1'b1;

    // Hold a second sub-word write behind the first
    wait_accept_wr(24, 64'h0000_0000_0000_00f0);
    w1 = last_wr_alloc_idx;
    check(wq_rmw_pend[w1], "first sub-word write waits for its RMW fill");
    script_wr_q.push_back(24);
    script_wr_mask_q.push_back(64'h0000_0000_0000_0f00);
    held = 0;
    for (int i = 0; i < 10; i++) begin
      tb_cycle();
      if (wr_pend && qos_wr_ins_valid && !txq_wr_ins_ready) held++;
    end
    check(held == 10 && wr_pend, "second sub-word write held behind the unissued first one");

    // Let reads of another line pass the held write
    wait_accept_rd(25);
    check(wr_pend, "held write still waits after a read of another line");

    // Issue the first write, then the held one enters. The write queue never looks empty meanwhile,
    // so a drain cannot pass the held write.
    pick_en = 1'b1;
    n = 0;
    held = 0;
    while (wr_pend && n < 2000) begin
      tb_cycle();
      if (wr_pend && txq_wq_empty) held++;
      n++;
    end
    check(!wr_pend && !wq_known[w1], "held sub-word write entered once the first one issued");
    check(held == 0, $sformatf("write queue reported empty in %0d cycles while a write was held", held));
    rmw_mode = 1'b0;
    drain("one write per line");

    // Check that full writes still merge into the unissued write of their line
    script_mode = 1'b1;
    pick_en = 1'b0;
    wait_accept_wr(26, {64{1'b1}});
    wait_accept_wr(26, {64{1'b1}});
    check(last_wr_merged, "full write merges into the unissued write of its line");
    p_rsp_ok = 75;
    drain("merge with ECC on");
  endtask

  // Directed, ECC on: a write held for its line must not keep other lines' writes out. Two sub-word
  // writes to one line wait behind an older read that is refused its ECC line, and a write to another
  // line follows them. The insert arbiter moves the held write out of the insert register, the queue
  // names the write it waits for, and the held write enters after that write's WR.
  task automatic directed_insert_stall();
    /*verilator no_inline_task*/
    int n;
    int w1;
    int held_cycles;
    int empty_cycles;
    $display("[%0d] directed: ECC on, writes of other lines behind a write held for its line", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    p_rsp_ok = 100;
    rmw_mode = 1'b1;
    refuse_reads = 1'b1;
    hold_model = 1'b1;
    wait_accept_rd(30);
    wait_accept_wr(30, 64'h0000_0000_0000_00f0);
    w1 = last_wr_alloc_idx;
    script_wr_q.push_back(30);
    script_wr_mask_q.push_back(64'h0000_0000_0000_0f00);
    script_wr_q.push_back(31);
    script_wr_mask_q.push_back({64{1'b1}});
    n = 0;
    held_cycles = 0;
    while ((script_wr_q.size() > 0 || wr_pend) && n < 200) begin
      tb_cycle();
      if (txq_wr_ins_held) begin
        held_cycles++;
        check(txq_wr_ins_wait_valid && int'(txq_wr_ins_wait_idx) == w1, $sformatf(
              "held write names the write it waits for: %0d/%0d, expected %0d", txq_wr_ins_wait_valid,
              txq_wr_ins_wait_idx, w1));
      end
      n++;
    end
    check(held_cycles > 0 && hold_moves > 0, "second sub-word write held and moved out of the insert register");
    check(script_wr_q.size() == 0 && !wr_pend, $sformatf("write to another line still waits after %0d cycles", n));
    check(hold_valid && wq_known[w1], "held write still waits for the first one");

    // Let the first write issue, then the held write enters after its WR
    refuse_reads = 1'b0;
    pick_en = 1'b1;
    n = 0;
    empty_cycles = 0;
    while ((hold_valid || wr_pend) && n < 2000) begin
      tb_cycle();
      if (hold_valid && txq_wq_empty) empty_cycles++;
      if (wr_pend && !hold_valid && qos_wr_ins_valid && txq_wr_ins_ready) begin
        check(!wq_known[w1], "held write enters only after the write it waits for");
      end
      n++;
    end
    check(!hold_valid && !wr_pend, $sformatf("held write entered within %0d cycles", n));
    check(empty_cycles == 0, $sformatf("write queue reported empty in %0d cycles while a write was held",
                                       empty_cycles));
    hold_model = 1'b0;
    refuse_reads = 1'b0;
    rmw_mode = 1'b0;
    p_rsp_ok = 75;
    drain("insert stall");
  endtask

  // Directed, ECC on: reads that an inheriting write waits for inherit its priority
  task automatic directed_war_inherit();
    /*verilator no_inline_task*/
    int rd_old;
    int rd_other;
    int wr_line;
    int rt_asks;
    int n;
    $display("[%0d] directed: ECC on, older reads of an inheriting write", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    p_rsp_ok = 100;
    refuse_reads = 1'b1;

    // Queue a read and a younger write on each of two lines
    wait_accept_rd(28);
    rd_old = last_rd_alloc_idx;
    wait_accept_rd(29);
    rd_other = last_rd_alloc_idx;
    wait_accept_wr(28, {64{1'b1}});
    wr_line = last_wr_alloc_idx;
    wait_accept_wr(29, {64{1'b1}});
    run_cycles(6);
    check(!txq_wq_ready[wr_line], "write waits for the older read of its line");
    check(!txq_rq_fill_due[rd_old] && !txq_rq_fill_due[rd_other], "no read inherits before the write does");

    // Give the first write a late read's priority
    war_allow[rd_old] = 1'b1;
    sch_wq_due[wr_line] = 1'b1;
    rt_asks = 0;
    for (int i = 0; i < 40; i++) begin
      tb_cycle();
      if (txq_ecc_req_valid && !txq_ecc_req_wr && txq_ecc_req_idx == 6'(rd_old) && txq_ecc_req_rt) rt_asks++;
    end
    check(rt_asks > 0, $sformatf("older read asks for its line as real-time (%0d requests)", rt_asks));

    // Grant its line, then it is due, and the other read is not
    refuse_reads = 1'b0;
    force_rsp_ready = 1'b1;
    force_rsp_ready_val = 1'b1;
    n = 0;
    while (!m_rd_ok[rd_old] && n < 40) begin
      tb_cycle();
      n++;
    end
    run_cycles(2);
    check(m_rd_ok[rd_old] && txq_rq_fill_due[rd_old] && !txq_rq_fill_due[rd_other],
          "older read of the inheriting write due once its check bytes are valid");

    // Drop the write's priority
    sch_wq_due = 32'h0;
    run_cycles(2);
    check(!txq_rq_fill_due[rd_old], "older read no longer due once the write stops inheriting");
    war_allow = 64'h0;
    force_rsp_ready = 1'b0;
    p_rsp_ok = 75;
    drain("older reads inherit");
  endtask

  // Directed, ECC on: a late read passes its deadline to the fill of its own line only
  task automatic directed_fill_due();
    /*verilator no_inline_task*/
    int rd;
    int fill_own;
    int fill_other;
    int own_line;
    $display("[%0d] directed: ECC on, deadline passed to the fill of the read's line", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    p_rsp_ok = 100;
    ecc_line_full = 16'h0;
    force_rsp_ready = 1'b1;
    force_rsp_ready_val = 1'b0;
    wait_accept_rd(40);
    rd = last_rd_alloc_idx;
    run_cycles(8);
    check(m_pinned[rd] && !m_rd_ok[rd], "directed fill: read pinned and waiting");
    own_line = m_line[rd];
    ecc_mix = 1'b1;
    force_rd_kind = KIND_FILL;
    force_rd_payload = own_line;
    wait_accept_rd(41);
    fill_own = last_rd_alloc_idx;
    force_rd_payload = (own_line + 1) % 16;
    wait_accept_rd(42);
    fill_other = last_rd_alloc_idx;
    force_rd_kind = -1;
    ecc_mix = 1'b0;
    qos_rq_late[rd] = 1'b1;
    run_cycles(4);
    check(txq_rq_fill_due[fill_own] && !txq_rq_fill_due[fill_other] && !txq_rq_fill_due[rd],
          "fill of the late read's line due, the other fill not");
    qos_rq_late[rd] = 1'b0;
    run_cycles(4);
    check(!txq_rq_fill_due[fill_own], "fill no longer due once the read is not late");
    qos_rq_late[rd] = 1'b1;
    ecc_line_full[own_line] = 1'b1;
    run_cycles(4);
    check(!txq_rq_fill_due[fill_own], "fill no longer due once the read has its check bytes");
    qos_rq_late = 64'h0;
    force_rsp_ready = 1'b0;
    p_rsp_ok = 75;
    drain("fill deadline");
  endtask

  // Directed, ECC on: writes stop asking for lines at the cap, reads keep asking
  task automatic directed_write_cap();
    /*verilator no_inline_task*/
    int pins;
    int rd_pinned;
    $display("[%0d] directed: ECC on, lines held by waiting writes", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    p_rsp_ok = 100;
    for (int i = 0; i < 12; i++) begin
      script_wr_q.push_back(32 + i);
      script_wr_mask_q.push_back(csr_bl32 ? {64{1'b1}} : {32'h0, 32'hffff_ffff});
    end
    for (int i = 0; i < 4; i++) script_rd_q.push_back(48 + i);
    run_cycles(80);
    pins = 0;
    rd_pinned = 0;
    for (int w = 0; w < wq_n; w++) if (m_wpin[w]) pins++;
    for (int r = 0; r < rq_n; r++) if (rq_known[r] && m_pinned[r]) rd_pinned++;
    check(pins == 8, $sformatf("write line cap: %0d lines granted to 12 waiting writes", pins));
    check(rd_pinned == 4, $sformatf("reads keep getting lines at the write cap: %0d of 4", rd_pinned));
    if (pins > max_wpin) max_wpin = pins;
    p_rsp_ok = 75;
    drain("write line cap");
  endtask

  // Directed, ECC on: a waiting write and the cap of eight writes. The waiting write is locked by a
  // forward copy while early sub-word writes ask for lines, and their older reads are refused during the
  // wait. If the writes took the whole cap, the waiting write could never be asked again and the marked
  // reads would be held for good. Every request is then granted, and the queues must drain.
  task automatic directed_lookup_cap();
    /*verilator no_inline_task*/
    int x;
    int x_asks;
    int pins;
    int n;
    bit [63:0] sub_mask;
    $display("[%0d] directed: ECC on, waiting write behind the cap of eight writes", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    p_rsp_ok = 100;
    rmw_mode = 1'b1;
    force_rd_class = 0;
    sub_mask = 64'h0000_0000_0000_00f0;

    // Refuse the write twice so that it becomes the waiting lookup
    refuse_wr_mask = '1;
    wait_accept_wr(60, {64{1'b1}});
    x = last_wr_alloc_idx;
    refuse_wr_mask = '0;
    refuse_wr_mask[x] = 1'b1;
    x_asks = 0;
    n = 0;
    while (x_asks < 2 && n < 100) begin
      tb_cycle();
      if (txq_ecc_req_valid && txq_ecc_req_wr && txq_ecc_req_idx == 6'(x)) x_asks++;
      n++;
    end
    check(x_asks == 2, $sformatf("waiting write asked %0d times", x_asks));

    // Lock it with a long forward copy to a read of its line
    copy_delay_fixed = 400;
    wait_accept_rd(60);
    check(last_rd_fwd, "read of the waiting write's line forwarded");

    // Queue reads that are refused and marked, then sub-word writes of their lines
    refuse_reads = 1'b1;
    for (int i = 0; i < 8; i++) script_rd_q.push_back(61 + i);
    run_cycles(40);
    for (int i = 0; i < 8; i++) begin
      script_wr_q.push_back(61 + i);
      script_wr_mask_q.push_back(sub_mask);
    end
    n = 0;
    pins = 0;
    while (pins < 8 && n < 200) begin
      tb_cycle();
      pins = 0;
      for (int w = 0; w < wq_n; w++) if (wq_known[w] && m_wpin[w] && wq_line_of[w] != 60) pins++;
      n++;
    end
    $display("[%0d] %0d sub-word writes hold lines while the waiting write is locked", cycle, pins);
    check(!m_granted[x] && fwd_busy, $sformatf("setup: waiting write granted %0d, copy busy %0d", m_granted[x],
                                               fwd_busy));
    check(pins < 8, "cap filled while the waiting write had no request in flight");

    // Let the copy end, then grant every request
    while (fwd_busy) tb_cycle();
    run_cycles(20);
    refuse_reads = 1'b0;
    refuse_wr_mask = '0;
    copy_delay_fixed = 0;
    force_rd_class = -1;
    rmw_mode = 1'b0;
    p_rsp_ok = 75;
    drain("waiting write behind the cap");
  endtask

  // Directed, ECC on then off: a waiting write's mark and wait are dropped while ECC is off, so a read
  // held behind the frozen wait is asked once ECC is back on
  task automatic directed_ecc_off_marks();
    /*verilator no_inline_task*/
    int x;
    int rd;
    int x_asks;
    int rd_asks;
    int n;
    $display("[%0d] directed: lookup marks dropped while ECC is off", cycle);
    script_mode = 1'b1;
    pick_en = 1'b0;
    p_rsp_ok = 100;
    force_rd_class = 0;

    // Refuse a write until it waits and no other general lookup is asked (two asks to wait, four more to
    // freeze)
    refuse_wr_mask = '1;
    wait_accept_wr(70, {64{1'b1}});
    x = last_wr_alloc_idx;
    x_asks = 0;
    n = 0;
    while (x_asks < 6 && n < 100) begin
      tb_cycle();
      if (txq_ecc_req_valid && txq_ecc_req_wr && txq_ecc_req_idx == 6'(x)) x_asks++;
      n++;
    end
    wait_accept_rd(71);
    rd = last_rd_alloc_idx;
    rd_asks = 0;
    for (int i = 0; i < 30; i++) begin
      tb_cycle();
      if (txq_ecc_req_valid && !txq_ecc_req_wr && txq_ecc_req_idx == 6'(rd)) rd_asks++;
    end
    check(x_asks == 6 && rd_asks == 0, $sformatf("frozen wait: write asked %0d times, read %0d times", x_asks, rd_asks));

    // Switch ECC off as the write's answer arrives, when no other request is in flight
    n = 0;
    while (!(txq_ecc_req_valid && txq_ecc_req_wr && txq_ecc_req_idx == 6'(x)) && n < 20) begin
      tb_cycle();
      n++;
    end
    run_cycles(2);
    csr_ecc_en = 1'b0;
    run_cycles(10);
    csr_ecc_en = 1'b1;

    // The read no longer waits behind the write
    n = 0;
    while (!(txq_ecc_req_valid && !txq_ecc_req_wr && txq_ecc_req_idx == 6'(rd)) && n < 20) begin
      tb_cycle();
      n++;
    end
    check(n < 20, "read asked for its line once ECC is back on");
    refuse_wr_mask = '0;
    force_rd_class = -1;
    p_rsp_ok = 75;
    drain("ECC off drops the marks");
  endtask

  // Random traffic phase
  task automatic random_phase(input string name, input int cycles, input int lines);
    /*verilator no_inline_task*/
    script_mode = 1'b0;
    pick_en = 1'b1;
    rows_en = 1'b1;
    rand_lines = lines;
    for (int c = 0; c < cycles; c++) begin
      if (c % 500 == 0) begin
        p_rd = 20 + rnd(60);
        p_wr = 20 + rnd(60);
        copy_delay_max = 1 + rnd(8);
      end
      tb_cycle();
      if (c % 2000 == 1999)
        $display("[%0d] %s: %0d cycles, %0d reads, %0d writes, %0d passed, %0d failed", cycle,
                 name, c + 1, rd_ins_count, wr_ins_count, passed, failed);
    end
    drain(name);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9e37_79b9 ^ (seed * 32'h85eb_ca6b);
    if (rng_state == 0) rng_state = 1;
    $display("tb_txq: seed %0d", seed);

    // Reset state
    csr_bl32 = 1'b1;
    csr_ecc_en = 1'b0;
    qos_rd_ins_kind = 2'd0;
    qos_wr_ins_src = 2'd0;
    ecc_rsp_valid = 1'b0;
    ecc_rsp_wr = 1'b0;
    ecc_rsp_idx = 6'd0;
    ecc_rsp_ok = 1'b0;
    ecc_rsp_ready = 1'b0;
    ecc_rsp_line = 4'd0;
    ecc_line_full = 16'd0;
    qos_rq_late = 64'h0;
    qos_wr_ins_rmw = 1'b0;
    dp_rmw_idx = 5'd0;
    dp_rmw_done_valid = 1'b0;
    dp_rmw_done_idx = 5'd0;
    dp_rmw_done_poison = 8'd0;
    qos_rd_ins_valid = 1'b0;
    qos_rd_ins_port = 3'h0;
    qos_rd_ins_class = 2'h0;
    qos_rd_ins_laddr = 28'h0;
    qos_rd_ins_rank = 1'b0;
    qos_rd_ins_bank = 4'h0;
    qos_rd_ins_row = 18'h0;
    qos_rd_ins_col = 6'h0;
    qos_rd_ins_rbl = 7'h0;
    qos_wr_ins_valid = 1'b0;
    qos_wr_ins_port = 3'h0;
    qos_wr_ins_class = 2'h0;
    qos_wr_ins_laddr = 28'h0;
    qos_wr_ins_rank = 1'b0;
    qos_wr_ins_bank = 4'h0;
    qos_wr_ins_row = 18'h0;
    qos_wr_ins_col = 6'h0;
    qos_wr_ins_wbl = 7'h0;
    qos_wr_ins_mask = 64'h0;
    bnk_open = 32'h0;
    bnk_open_row = '0;
    bnk_ev_valid = 2'b00;
    bnk_ev_code = 8'h0;
    bnk_ev_rank = 2'b00;
    bnk_ev_bank = 8'h0;
    bnk_ev_row = 36'h0;
    bnk_ev_ap = 2'b00;
    bnk_col_issue_valid = 1'b0;
    bnk_col_issue_wr = 1'b0;
    bnk_col_issue_idx = 6'h0;
    bnk_col_drop_valid = 1'b0;
    bnk_col_drop_wr = 1'b0;
    bnk_col_drop_idx = 6'h0;
    sch_rq_busy = 64'h0;
    sch_wq_busy = 32'h0;
    sch_wq_due = 32'h0;
    axi_merge_done = 1'b0;
    axi_fwd_done = 1'b0;
    qos_wr_hold_busy = 1'b0;
    qos_wr_ins_line_held = 1'b0;
    held_seen = 1'b0;
    hold_from = 1'b0;
    rd_credit = RQ_N;
    wr_credit = WQ_N;
    for (int l = 0; l < nline; l++) begin
      for (int i = 0; i < nbyte; i++) begin
        ref_mem[l][i] = 0;
        dram[l][i] = 0;
      end
    end
    for (int rk = 0; rk < nrank; rk++) begin
      for (int bk = 0; bk < nbank; bk++) begin
        open_q[rk][bk] = 1'b0;
        open_row_q[rk][bk] = 0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Run the waiting write behind the cap of eight writes alone
    if ($test$plusargs("lookup_cap")) begin
      csr_ecc_en = 1'b1;
      directed_lookup_cap();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_txq failed");
      $finish;
    end

    // Run the write insert stall alone, as its own case unit_txq_stall
    if ($test$plusargs("insert_stall")) begin
      csr_ecc_en = 1'b1;
      directed_insert_stall();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_txq failed");
      $finish;
    end

    // Directed cases
    $display("[%0d] directed: merge, forward and pick orders", cycle);
    directed_orders();
    directed_youngest();
    directed_hold();
    directed_line_held();
    txq_insert_back_to_back();
    txq_confirm_same_cycle();
    txq_pick_merge_race();
    directed_full();

    // Random traffic on a few lines, 64-byte then 32-byte accesses
    random_phase("random BL32", 12000, RAND_LINES);
    random_phase("random BL32 wide", 4000, 64);
    csr_bl32 = 1'b0;
    random_phase("random BL16", 8000, RAND_LINES);
    csr_bl32 = 1'b1;
    csr_ecc_en = 1'b1;
    directed_write_cap();
    directed_fill_due();
    directed_rt_retry();
    directed_chain_hold();
    directed_line_held();
    directed_war_inherit();
    directed_lookup_cap();
    directed_ecc_off_marks();
    random_phase("random BL32 ECC on", 8000, RAND_LINES);
    ecc_mix = 1'b1;
    inherit_mode = 1'b1;
    random_phase("random BL32 ECC on, internal traffic", 12000, RAND_LINES);
    csr_bl32 = 1'b0;
    random_phase("random BL16 ECC on, internal traffic", 8000, RAND_LINES);
    rmw_mode = 1'b1;
    random_phase("random BL16 ECC on, RMW", 12000, RAND_LINES);
    csr_bl32 = 1'b1;
    random_phase("random BL32 ECC on, RMW", 16000, RAND_LINES);
    rmw_mode = 1'b0;
    inherit_mode = 1'b0;
    qos_rq_late = 64'h0;
    ecc_mix = 1'b0;
    csr_ecc_en = 1'b0;
    $display("[%0d] ECC line requests %0d, granted %0d, real-time %0d; RMW merges %0d (%0d poisoned); %0d reads passed a waiting sub-word write",
             cycle, ecc_req_count, ecc_ok_count, ecc_rt_first, rmw_count, poison_count, rmw_pass_count);
    check(rmw_count > 100 && poison_count > 10, "RMW merges exercised");
    check(rmw_pass_count > 100, "reads passed a sub-word write that waits for its line");
    $display("[%0d] at most %0d lines held by waiting writes", cycle, max_wpin);
    check(max_wpin == 8, "write line cap reached");
    check(fill_due_seen > 0, "fills inherited a deadline");
    check(ecc_req_count > 1000 && ecc_ok_count > 500, "ECC line requests exercised");
    check(vis_count == port_wr_ins_count, "one visibility pulse per port write");
    check(rd_done_count == rd_ins_count, "every read answered once");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_txq failed");
    $finish;
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 220000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_txq: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_txq: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_txq: %0d cycles", wd_cycles);

endmodule
