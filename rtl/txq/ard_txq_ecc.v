// Queue-side ECC line requests

module ard_txq_ecc (
    clk,
    rst_n,
    ecc_en,
    rd_alloc,
    rd_alloc_idx,
    rd_alloc_needs,
    rd_alloc_port,
    wr_alloc,
    wr_alloc_idx,
    wr_alloc_needs,
    wr_issue,
    rq_valid,
    rq_dep_valid,
    rq_kind,
    rq_rbl,
    rq_rt,
    rq_laddr,
    rq_late,
    rq_fill,
    rq_fill_line,
    wq_elig,
    wq_laddr,
    wq_inherit,
    ecc_rsp_valid,
    ecc_rsp_wr,
    ecc_rsp_idx,
    ecc_rsp_ok,
    ecc_rsp_ready,
    ecc_rsp_line,
    ecc_line_full,
    rq_ecc_ok_d,
    rq_ecc_wait,
    rq_fill_due,
    wq_ecc_ok_d,
    wq_ecc_wait,
    txq_ecc_req_valid,
    txq_ecc_req_wr,
    txq_ecc_req_idx,
    txq_ecc_req_laddr,
    txq_ecc_req_rt,
    txq_ecc_req_port
);

  // Only widths of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RQ_N = ARD_RQ_N;
  localparam RQ_W = ARD_RQ_W;
  localparam WQ_N = ARD_WQ_N;
  localparam WQ_W = ARD_WQ_W;
  localparam REQ_W = ARD_ECC_REQ_IDX_W;
  localparam CNT_W = WQ_W + 1;

  // Cap on lines held by writes that wait for their WR, so reads keep lines under write load
  localparam WR_PIN_MAX = 8;
  localparam [CNT_W-1:0] HELD_MAX = WR_PIN_MAX;
  localparam [CNT_W-1:0] HELD_LAST = WR_PIN_MAX - 1;

  // Retries of the waiting lookup after which no other general lookup is asked
  localparam WAIT_TRIES = 4;
  localparam TRY_W = 3;
  localparam [TRY_W-1:0] TRIES_LAST = WAIT_TRIES - 1;

  input clk;
  input rst_n;
  input ecc_en;

  input rd_alloc;
  input [RQ_W-1:0] rd_alloc_idx;
  input rd_alloc_needs;
  input [ARD_PORT_W-1:0] rd_alloc_port;
  input wr_alloc;
  input [WQ_W-1:0] wr_alloc_idx;
  input wr_alloc_needs;
  input [WQ_N-1:0] wr_issue;

  input [RQ_N-1:0] rq_valid;
  input [RQ_N-1:0] rq_dep_valid;
  input [RQ_N*ARD_TAG_KIND_W-1:0] rq_kind;
  // Only the parent index and the scrub flag of the payload are read
  /* verilator lint_off UNUSEDSIGNAL */
  input [RQ_N*ARD_RBL_W-1:0] rq_rbl;
  /* verilator lint_on UNUSEDSIGNAL */
  input [RQ_N-1:0] rq_rt;
  input [RQ_N*ARD_LADDR_W-1:0] rq_laddr;
  input [RQ_N-1:0] rq_late;
  input [RQ_N-1:0] rq_fill;
  input [RQ_N*ARD_ECC_LINE_W-1:0] rq_fill_line;
  input [WQ_N-1:0] wq_elig;
  input [WQ_N*ARD_LADDR_W-1:0] wq_laddr;
  input [WQ_N-1:0] wq_inherit;

  input ecc_rsp_valid;
  input ecc_rsp_wr;
  input [REQ_W-1:0] ecc_rsp_idx;
  input ecc_rsp_ok;
  input ecc_rsp_ready;
  input [ARD_ECC_LINE_W-1:0] ecc_rsp_line;
  input [ARD_ECC_LINES-1:0] ecc_line_full;

  output reg [RQ_N-1:0] rq_ecc_ok_d;
  output [RQ_N-1:0] rq_ecc_wait;
  output [RQ_N-1:0] rq_fill_due;
  output reg [WQ_N-1:0] wq_ecc_ok_d;
  output [WQ_N-1:0] wq_ecc_wait;

  output reg txq_ecc_req_valid;
  output reg txq_ecc_req_wr;
  output reg [REQ_W-1:0] txq_ecc_req_idx;
  output reg [ARD_LADDR_W-1:0] txq_ecc_req_laddr;
  output reg txq_ecc_req_rt;
  output reg [ARD_PORT_W-1:0] txq_ecc_req_port;

  // Read entry state
  reg [RQ_N-1:0] rq_ok_q;
  reg [RQ_N-1:0] rq_pinned_q;
  reg [RQ_N-1:0] rq_busy_q;
  reg [ARD_ECC_LINE_W-1:0] rq_line_q[0:RQ_N-1];
  reg [ARD_PORT_W-1:0] rq_port_q[0:RQ_N-1];

  // Write entry state
  reg [WQ_N-1:0] wq_ok_q;
  reg [WQ_N-1:0] wq_busy_q;
  reg [WQ_N-1:0] wq_pin_q;
  reg [CNT_W-1:0] wr_held_cnt_q;
  reg wr_room_q;
  wire [CNT_W-1:0] wr_held_base;
  wire wr_rsp_ok;
  wire wr_rsp_refused;
  wire wr_unpin;

  // Pick stage
  reg pick_valid_q;
  reg pick_wr_q;
  reg [RQ_N-1:0] pick_hot_q;
  wire [REQ_W-1:0] pick_idx_q;
  reg turn_wr_q;

  reg [RQ_N-1:0] rd_cand;
  reg [RQ_N-1:0] rt_cand;
  reg [RQ_N-1:0] rd_free;
  reg [RQ_N-1:0] rd_gen;
  reg [RQ_N-1:0] rd_fresh_pool;
  reg [RQ_N-1:0] rd_marked_pool;
  reg [RQ_N-1:0] rd_free_pool;
  reg [WQ_N-1:0] wr_cand;
  reg [WQ_N-1:0] wr_free;
  reg [WQ_N-1:0] wr_gen;
  reg [WQ_N-1:0] wr_fresh_pool;
  reg [WQ_N-1:0] wr_marked_pool;
  reg [2*RQ_N-1:0] rd_fresh_pick;
  reg [2*RQ_N-1:0] rd_marked_pick;
  reg [RQ_N-1:0] rd_fresh_hot;
  reg [RQ_N-1:0] rd_marked_hot;
  reg [RQ_N-1:0] rd_gen_hot;
  reg [RQ_N-1:0] rd_first_hot;
  // The write picks are made at the read width, and only the write entries of each half are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*RQ_N-1:0] wr_fresh_pick;
  reg [2*RQ_N-1:0] wr_marked_pick;
  reg [RQ_N-1:0] wr_free_below;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WQ_N-1:0] wr_gen_hot;
  reg [WQ_N-1:0] wr_first_hot;
  reg rd_fresh_any;
  reg rd_marked_any;
  reg wr_fresh_any;
  reg wr_marked_any;
  reg use_marked;
  reg rd_pick_wait;
  reg wr_pick_wait;
  reg rd_any;
  reg wr_any;
  reg rd_pick_gen;
  reg wr_pick_gen;
  reg pick_rd;
  reg pick_wr;

  // Refused general lookups, served one at a time in rotation. The frozen flag is set with the retry
  // that reaches WAIT_TRIES, so the count's compare stays out of the pick.
  reg [RQ_N-1:0] rq_refused_q;
  reg [WQ_N-1:0] wq_refused_q;
  reg [RQ_N-1:0] rd_fresh_mask_q;
  reg [RQ_N-1:0] rd_marked_mask_q;
  reg [WQ_N-1:0] wr_fresh_mask_q;
  reg [WQ_N-1:0] wr_marked_mask_q;
  reg wait_q;
  reg wait_wr_q;
  reg [REQ_W-1:0] wait_idx_q;
  reg [TRY_W-1:0] wait_tries_q;
  reg wait_frozen_q;
  reg wait_flight_q;
  wire refused_any;
  reg rsp_general;
  reg rsp_was_refused;

  // RMW fills and their parent writes
  reg [RQ_N-1:0] rmw_fill;
  reg [RQ_N-1:0] parent_ok_q;
  reg [WQ_N-1:0] wq_early_q;
  reg [WQ_N-1:0] early_d;
  reg [RQ_N-1:0] rd_busy_d;
  reg [WQ_N-1:0] wr_busy_d;
  reg [RQ_N-1:0] rd_rsp_hot;
  reg [WQ_N-1:0] wr_rsp_hot;

  // Lines that a read past its deadline is pinned to and waits on
  reg [ARD_ECC_LINES-1:0] line_late;
  reg [ARD_ECC_LINES-1:0] line_late_q;
  reg [RQ_N-1:0] fill_due_q;

  // RMW fills of writes that hold a late read's priority
  reg [RQ_N-1:0] rmw_inherit_q;
  wire [RQ_N-1:0] rq_rt_lookup = rq_rt | rmw_inherit_q;
  wire [RQ_N-1:0] rq_urgent = (rq_late | rmw_inherit_q) & rq_valid;

  integer r;
  integer w;
  integer l;

  // Decode responses
  always @* begin
    rd_rsp_hot = {RQ_N{1'b0}};
    wr_rsp_hot = {WQ_N{1'b0}};
    if (ecc_rsp_valid && !ecc_rsp_wr) begin
      rd_rsp_hot[ecc_rsp_idx[RQ_W-1:0]] = 1'b1;
    end
    if (ecc_rsp_valid && ecc_rsp_wr) begin
      wr_rsp_hot[ecc_rsp_idx[WQ_W-1:0]] = 1'b1;
    end
  end

  // Mark the entries that have a set bit below them
  // The OR is formed in doubling steps rather than as a borrow chain, so its depth grows with the log
  // of the queue size.
  function automatic [RQ_N-1:0] set_below;
    input [RQ_N-1:0] vec;
    reg [RQ_N-1:0] acc;
    integer span;
    begin
      acc = vec << 1;
      for (span = 1; span < RQ_N; span = span * 2) begin
        acc = acc | (acc << span);
      end
      set_below = acc;
    end
  endfunction

  // Find the first candidate at or after a rotation pointer, as a one-hot vector, and the mask of the
  // entries above it
  // The pointer is kept as the mask of the entries at or after it. The lowest candidate in the mask and
  // the lowest of all are found side by side and chosen last, so the reduction of the masked part does
  // not feed the search. The entries with a candidate below them give both the pick and the mask above
  // it, which is the pointer one past the pick. That mask is empty past the last entry, and the first
  // candidate from an empty mask is the same as from a full one. Write vectors are passed zero-extended
  // to the read width, so one function serves both queues.
  function automatic [2*RQ_N-1:0] first_pick;
    input [RQ_N-1:0] cand;
    input [RQ_N-1:0] mask;
    reg [RQ_N-1:0] upper;
    reg [RQ_N-1:0] upper_above;
    reg [RQ_N-1:0] cand_above;
    begin
      upper = cand & mask;
      upper_above = set_below(upper);
      cand_above = set_below(cand);
      first_pick = (|upper) ? {upper_above, upper & ~upper_above} : {cand_above, cand & ~cand_above};
    end
  endfunction

  // Encode a one-hot vector
  function automatic [RQ_W-1:0] hot_index;
    input [RQ_N-1:0] hot;
    integer n;
    begin
      hot_index = {RQ_W{1'b0}};
      for (n = 0; n < RQ_N; n = n + 1) begin
        if (hot[n]) hot_index = hot_index | n[RQ_W-1:0];
      end
    end
  endfunction

  // Find the RMW fills and let each ask for its line only once its parent write holds it
  always @* begin
    for (r = 0; r < RQ_N; r = r + 1) begin
      rmw_fill[r] = rq_valid[r] && (rq_kind[r*ARD_TAG_KIND_W+:ARD_TAG_KIND_W] == ARD_TAG_INTERNAL) &&
          !rq_rbl[r*ARD_RBL_W+ARD_TAG_SCRUB_BIT];
    end
    early_d = {WQ_N{1'b0}};
    for (r = 0; r < RQ_N; r = r + 1) begin
      if (rmw_fill[r] && !rq_dep_valid[r]) begin
        early_d[rq_rbl[r*ARD_RBL_W+:WQ_W]] = 1'b1;
      end
    end
  end

  // Pick one entry per cycle, reads and writes in turn
  // Real-time reads and RMW fills whose parent holds the line come first among the reads, and writes
  // that hold a late read's priority first among the writes. None of them is refused for the count of
  // taken lines, so they pass the waiting lookup and the cap of eight writes. A general lookup that is
  // refused is marked, and marked lookups are asked again one at a time in rotation: the first of them
  // refused again becomes the waiting lookup. While it waits, only lookups never refused are asked
  // beside it, and after WAIT_TRIES refusals only the waiting one.
  // Two rules keep the cap from holding lookups back for good. While a write waits, other general writes
  // are asked only while it has a request in flight, so the cap always has room for it once it is
  // answered. A marked write is not counted as marked while the cap is full, so the reads that the
  // writes holding the cap wait for are not held behind it.
  assign refused_any = (|(rq_refused_q & rq_valid)) || (wr_room_q && (|wq_refused_q));

  always @* begin
    // Ask for nothing while ECC is off, because the cache drops every request then
    rd_cand = rq_valid & ~rq_dep_valid & ~rq_ok_q & ~rq_pinned_q & ~rq_busy_q & (~rmw_fill | parent_ok_q) &
        {RQ_N{ecc_en}};
    rt_cand = rd_cand & rq_rt_lookup;
    rd_free = rd_cand & (rq_rt_lookup | rmw_fill);
    rd_gen = rd_cand & ~rd_free;
    rd_free_pool = (|rt_cand) ? rt_cand : rd_free;

    wr_cand = (wq_elig | wq_early_q) & ~wq_ok_q & ~wq_busy_q & {WQ_N{ecc_en}};
    wr_free = wr_cand & wq_inherit;
    wr_gen = wr_cand & ~wq_inherit & {WQ_N{wr_room_q}};

    // Pick from the fresh and the marked pools side by side, and take the marked pick while no lookup
    // waits and one is marked. Without a waiting lookup or a mark, the fresh pool holds every general
    // candidate, because a marked candidate always counts in refused_any. The reduction of the marks
    // therefore only chooses between two finished picks.
    rd_fresh_pool = rd_gen & ~rq_refused_q & {RQ_N{!wait_frozen_q}};
    rd_marked_pool = rd_gen & rq_refused_q;
    wr_fresh_pool = wr_gen & ~wq_refused_q &
        {WQ_N{!wait_frozen_q && !(wait_q && wait_wr_q && !wait_flight_q)}};
    wr_marked_pool = wr_gen & wq_refused_q;
    rd_fresh_any = |rd_fresh_pool;
    rd_marked_any = |rd_marked_pool;
    wr_fresh_any = |wr_fresh_pool;
    wr_marked_any = |wr_marked_pool;
    rd_fresh_pick = first_pick(rd_fresh_pool, rd_fresh_mask_q);
    rd_marked_pick = first_pick(rd_marked_pool, rd_marked_mask_q);
    wr_fresh_pick = first_pick({{(RQ_N - WQ_N) {1'b0}}, wr_fresh_pool},
                               {{(RQ_N - WQ_N) {1'b0}}, wr_fresh_mask_q});
    wr_marked_pick = first_pick({{(RQ_N - WQ_N) {1'b0}}, wr_marked_pool},
                                {{(RQ_N - WQ_N) {1'b0}}, wr_marked_mask_q});
    rd_fresh_hot = rd_fresh_pick[RQ_N-1:0];
    rd_marked_hot = rd_marked_pick[RQ_N-1:0];
    use_marked = !wait_q && refused_any;
    rd_gen_hot = use_marked ? rd_marked_hot : rd_fresh_hot;
    wr_gen_hot = use_marked ? wr_marked_pick[WQ_N-1:0] : wr_fresh_pick[WQ_N-1:0];

    // Put the waiting lookup ahead of its pool
    rd_pick_wait = wait_q && !wait_wr_q && rd_gen[wait_idx_q[RQ_W-1:0]];
    wr_pick_wait = wait_q && wait_wr_q && wr_gen[wait_idx_q[WQ_W-1:0]];
    rd_pick_gen = rd_pick_wait || (use_marked ? rd_marked_any : rd_fresh_any);
    wr_pick_gen = wr_pick_wait || (use_marked ? wr_marked_any : wr_fresh_any);
    if (rd_pick_wait) begin
      rd_gen_hot = {RQ_N{1'b0}};
      rd_gen_hot[wait_idx_q[RQ_W-1:0]] = 1'b1;
    end
    if (wr_pick_wait) begin
      wr_gen_hot = {WQ_N{1'b0}};
      wr_gen_hot[wait_idx_q[WQ_W-1:0]] = 1'b1;
    end

    // Take the lowest lookup free of the count first
    wr_free_below = set_below({{(RQ_N - WQ_N) {1'b0}}, wr_free});
    rd_first_hot = (|rd_free) ? (rd_free_pool & ~set_below(rd_free_pool)) : rd_gen_hot;
    wr_first_hot = (|wr_free) ? (wr_free & ~wr_free_below[WQ_N-1:0]) : wr_gen_hot;

    rd_any  = (|rd_free) || rd_pick_gen;
    wr_any  = (|wr_free) || wr_pick_gen;
    pick_rd = rd_any && (!turn_wr_q || !wr_any);
    pick_wr = !pick_rd && wr_any;
  end

  // Compute the next ECC state of every entry
  always @* begin
    for (r = 0; r < RQ_N; r = r + 1) begin
      if (rd_alloc && rd_alloc_idx == r[RQ_W-1:0]) begin
        rq_ecc_ok_d[r] = !rd_alloc_needs;
        rd_busy_d[r]   = 1'b0;
      end else begin
        rq_ecc_ok_d[r] = rq_ok_q[r] || (rd_rsp_hot[r] && ecc_rsp_ok && ecc_rsp_ready) ||
            (rq_pinned_q[r] && ecc_line_full[rq_line_q[r]]);
        rd_busy_d[r] = (rq_busy_q[r] && !rd_rsp_hot[r]) || (pick_rd && rd_first_hot[r]);
      end
    end
    for (w = 0; w < WQ_N; w = w + 1) begin
      if (wr_alloc && wr_alloc_idx == w[WQ_W-1:0]) begin
        wq_ecc_ok_d[w] = !wr_alloc_needs;
        wr_busy_d[w]   = 1'b0;
      end else begin
        wq_ecc_ok_d[w] = wq_ok_q[w] || (wr_rsp_hot[w] && ecc_rsp_ok);
        wr_busy_d[w] = (wq_busy_q[w] && !wr_rsp_hot[w]) || (pick_wr && wr_first_hot[w]);
      end
    end
  end

  assign rq_ecc_wait = rq_valid & ~rq_ok_q;
  assign wq_ecc_wait = ~wq_ok_q;

  // Mark the RMW fills whose parent write holds a late read's priority
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_inherit_q <= {RQ_N{1'b0}};
    end else begin
      for (r = 0; r < RQ_N; r = r + 1) begin
        rmw_inherit_q[r] <= rq_valid[r] && !(rd_alloc && rd_alloc_idx == r[RQ_W-1:0]) &&
            (rq_kind[r*ARD_TAG_KIND_W+:ARD_TAG_KIND_W] == ARD_TAG_INTERNAL) &&
            !rq_rbl[r*ARD_RBL_W+ARD_TAG_SCRUB_BIT] && wq_inherit[rq_rbl[r*ARD_RBL_W+:WQ_W]];
      end
    end
  end

  // Pass a late read's deadline to the fill of its own line only
  // The registered flag is masked with the live entry, so it never outlasts the fill by a cycle. An
  // inheriting RMW fill is due like a late port read, once its check bytes are valid.
  assign rq_fill_due = (fill_due_q & rq_valid & rq_fill) | (rmw_inherit_q & rq_valid & rq_ok_q);

  always @* begin
    for (l = 0; l < ARD_ECC_LINES; l = l + 1) begin
      line_late[l] = 1'b0;
      for (r = 0; r < RQ_N; r = r + 1) begin
        if (rq_urgent[r] && rq_pinned_q[r] && !rq_ok_q[r] &&
            rq_line_q[r] == l[ARD_ECC_LINE_W-1:0]) begin
          line_late[l] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_late_q <= {ARD_ECC_LINES{1'b0}};
      fill_due_q <= {RQ_N{1'b0}};
    end else begin
      line_late_q <= line_late;
      for (r = 0; r < RQ_N; r = r + 1) begin
        fill_due_q[r] <= rq_valid[r] && rq_fill[r] &&
            line_late_q[rq_fill_line[r*ARD_ECC_LINE_W+:ARD_ECC_LINE_W]];
      end
    end
  end

  // Count writes that hold a grant or have a request in flight
  // An accepted request moves from in flight to granted, so only a refusal and an unpin lower the
  // count. The room flag is registered, which keeps the count's compare out of the pick.
  assign wr_rsp_ok = ecc_rsp_valid && ecc_rsp_wr && ecc_rsp_ok;
  assign wr_rsp_refused = ecc_rsp_valid && ecc_rsp_wr && !ecc_rsp_ok;
  assign wr_unpin = |(wr_issue & wq_pin_q);
  assign wr_held_base = wr_held_cnt_q - {{(CNT_W - 1) {1'b0}}, wr_rsp_refused} -
                        {{(CNT_W - 1) {1'b0}}, wr_unpin};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_pin_q <= {WQ_N{1'b0}};
      wr_held_cnt_q <= {CNT_W{1'b0}};
      wr_room_q <= 1'b1;
    end else begin
      wq_pin_q <= (wq_pin_q & ~wr_issue) | (wr_rsp_ok ? wr_rsp_hot : {WQ_N{1'b0}});
      wr_held_cnt_q <= wr_held_base + {{(CNT_W - 1) {1'b0}}, pick_wr};
      wr_room_q <= pick_wr ? (wr_held_base < HELD_LAST) : (wr_held_base < HELD_MAX);
    end
  end

  // Update entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ok_q <= {RQ_N{1'b0}};
      rq_pinned_q <= {RQ_N{1'b0}};
      rq_busy_q <= {RQ_N{1'b0}};
      wq_ok_q <= {WQ_N{1'b0}};
      wq_busy_q <= {WQ_N{1'b0}};
      for (r = 0; r < RQ_N; r = r + 1) begin
        rq_line_q[r] <= {ARD_ECC_LINE_W{1'b0}};
        rq_port_q[r] <= {ARD_PORT_W{1'b0}};
      end
    end else begin
      rq_ok_q <= rq_ecc_ok_d;
      rq_busy_q <= rd_busy_d;
      wq_ok_q <= wq_ecc_ok_d;
      wq_busy_q <= wr_busy_d;
      for (r = 0; r < RQ_N; r = r + 1) begin
        if (rd_alloc && rd_alloc_idx == r[RQ_W-1:0]) begin
          rq_pinned_q[r] <= 1'b0;
          rq_port_q[r] <= rd_alloc_port;
        end else if (rd_rsp_hot[r] && ecc_rsp_ok) begin
          rq_pinned_q[r] <= 1'b1;
          rq_line_q[r] <= ecc_rsp_line;
        end
      end
    end
  end

  // Mark refused general lookups and keep the waiting one
  always @* begin
    if (ecc_rsp_wr) begin
      rsp_general = !wq_inherit[ecc_rsp_idx[WQ_W-1:0]];
      rsp_was_refused = wq_refused_q[ecc_rsp_idx[WQ_W-1:0]];
    end else begin
      rsp_general = !rq_rt_lookup[ecc_rsp_idx[RQ_W-1:0]] && !rmw_fill[ecc_rsp_idx[RQ_W-1:0]];
      rsp_was_refused = rq_refused_q[ecc_rsp_idx[RQ_W-1:0]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_refused_q <= {RQ_N{1'b0}};
      wq_refused_q <= {WQ_N{1'b0}};
      wait_q <= 1'b0;
      wait_wr_q <= 1'b0;
      wait_idx_q <= {REQ_W{1'b0}};
      wait_tries_q <= {TRY_W{1'b0}};
      wait_frozen_q <= 1'b0;
      wait_flight_q <= 1'b0;
    end else if (!ecc_en) begin
      // Drop every mark and the waiting lookup while ECC is off, so none outlives its entry
      rq_refused_q <= {RQ_N{1'b0}};
      wq_refused_q <= {WQ_N{1'b0}};
      wait_q <= 1'b0;
      wait_frozen_q <= 1'b0;
      wait_flight_q <= 1'b0;
    end else begin
      // Track the waiting write's request in flight
      if (pick_wr && !(|wr_free) && wr_pick_wait) begin
        wait_flight_q <= 1'b1;
      end else if (ecc_rsp_valid && ecc_rsp_wr && ecc_rsp_idx == wait_idx_q) begin
        wait_flight_q <= 1'b0;
      end

      if (ecc_rsp_valid && ecc_rsp_ok) begin
        if (ecc_rsp_wr) begin
          wq_refused_q[ecc_rsp_idx[WQ_W-1:0]] <= 1'b0;
        end else begin
          rq_refused_q[ecc_rsp_idx[RQ_W-1:0]] <= 1'b0;
        end
        if (wait_q && wait_wr_q == ecc_rsp_wr && wait_idx_q == ecc_rsp_idx) begin
          wait_q <= 1'b0;
          wait_frozen_q <= 1'b0;
        end
      end else if (ecc_rsp_valid && rsp_general) begin
        if (ecc_rsp_wr) begin
          wq_refused_q[ecc_rsp_idx[WQ_W-1:0]] <= 1'b1;
        end else begin
          rq_refused_q[ecc_rsp_idx[RQ_W-1:0]] <= 1'b1;
        end
        if (wait_q && wait_wr_q == ecc_rsp_wr && wait_idx_q == ecc_rsp_idx) begin
          if (wait_tries_q != {TRY_W{1'b1}}) begin
            wait_tries_q  <= wait_tries_q + 1'b1;
            wait_frozen_q <= (wait_tries_q >= TRIES_LAST);
          end
        end else if (!wait_q && rsp_was_refused) begin
          wait_q <= 1'b1;
          wait_wr_q <= ecc_rsp_wr;
          wait_idx_q <= ecc_rsp_idx;
          wait_tries_q <= {{(TRY_W - 1) {1'b0}}, 1'b1};
          wait_frozen_q <= 1'b0;
        end
      end

      // A new entry starts unmarked, and a reused waiting entry is dropped
      if (rd_alloc) begin
        rq_refused_q[rd_alloc_idx] <= 1'b0;
        if (wait_q && !wait_wr_q && wait_idx_q[RQ_W-1:0] == rd_alloc_idx) begin
          wait_q <= 1'b0;
          wait_frozen_q <= 1'b0;
        end
      end
      if (wr_alloc) begin
        wq_refused_q[wr_alloc_idx] <= 1'b0;
        if (wait_q && wait_wr_q && wait_idx_q[WQ_W-1:0] == wr_alloc_idx) begin
          wait_q <= 1'b0;
          wait_frozen_q <= 1'b0;
          wait_flight_q <= 1'b0;
        end
      end
    end
  end

  // Move the rotation pointers past each general pick
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_fresh_mask_q <= {RQ_N{1'b1}};
      rd_marked_mask_q <= {RQ_N{1'b1}};
      wr_fresh_mask_q <= {WQ_N{1'b1}};
      wr_marked_mask_q <= {WQ_N{1'b1}};
    end else begin
      if (pick_rd && !(|rd_free) && !rd_pick_wait) begin
        if (use_marked) begin
          rd_marked_mask_q <= rd_marked_pick[2*RQ_N-1:RQ_N];
        end else begin
          rd_fresh_mask_q <= rd_fresh_pick[2*RQ_N-1:RQ_N];
        end
      end
      if (pick_wr && !(|wr_free) && !wr_pick_wait) begin
        if (use_marked) begin
          wr_marked_mask_q <= wr_marked_pick[RQ_N+WQ_N-1:RQ_N];
        end else begin
          wr_fresh_mask_q <= wr_fresh_pick[RQ_N+WQ_N-1:RQ_N];
        end
      end
    end
  end

  // Register each RMW fill's parent grant and the parents whose fill waits for no older write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parent_ok_q <= {RQ_N{1'b0}};
      wq_early_q <= {WQ_N{1'b0}};
    end else begin
      for (r = 0; r < RQ_N; r = r + 1) begin
        parent_ok_q[r] <= !(rd_alloc && rd_alloc_idx == r[RQ_W-1:0]) &&
            wq_ok_q[rq_rbl[r*ARD_RBL_W+:WQ_W]];
      end
      for (w = 0; w < WQ_N; w = w + 1) begin
        wq_early_q[w] <= early_d[w] && !(wr_alloc && wr_alloc_idx == w[WQ_W-1:0]);
      end
    end
  end

  // Register the pick, then send it with its line address
  // The pick is registered one-hot and encoded after the register.
  assign pick_idx_q = hot_index(pick_hot_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_wr_q <= 1'b0;
      pick_hot_q <= {RQ_N{1'b0}};
      turn_wr_q <= 1'b0;
      txq_ecc_req_valid <= 1'b0;
      txq_ecc_req_wr <= 1'b0;
      txq_ecc_req_idx <= {REQ_W{1'b0}};
      txq_ecc_req_laddr <= {ARD_LADDR_W{1'b0}};
      txq_ecc_req_rt <= 1'b0;
      txq_ecc_req_port <= {ARD_PORT_W{1'b0}};
    end else begin
      pick_valid_q <= pick_rd || pick_wr;
      pick_wr_q <= pick_wr;
      pick_hot_q <= pick_wr ? {{(RQ_N - WQ_N) {1'b0}}, wr_first_hot} : rd_first_hot;
      if (pick_rd) begin
        turn_wr_q <= 1'b1;
      end else if (pick_wr) begin
        turn_wr_q <= 1'b0;
      end
      txq_ecc_req_valid <= pick_valid_q;
      txq_ecc_req_wr <= pick_wr_q;
      txq_ecc_req_idx <= pick_idx_q;
      if (pick_wr_q) begin
        txq_ecc_req_laddr <= wq_laddr[pick_idx_q[WQ_W-1:0]*ARD_LADDR_W+:ARD_LADDR_W];
        txq_ecc_req_rt <= wq_inherit[pick_idx_q[WQ_W-1:0]];
        txq_ecc_req_port <= {ARD_PORT_W{1'b0}};
      end else begin
        txq_ecc_req_laddr <= rq_laddr[pick_idx_q[RQ_W-1:0]*ARD_LADDR_W+:ARD_LADDR_W];
        txq_ecc_req_rt <= rq_rt_lookup[pick_idx_q[RQ_W-1:0]];
        txq_ecc_req_port <= rq_port_q[pick_idx_q[RQ_W-1:0]];
      end
    end
  end

endmodule
