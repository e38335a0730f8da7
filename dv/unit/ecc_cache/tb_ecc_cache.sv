// ECC cache unit testbench

module tb_ecc_cache;

  `include "ard_defs.vh"

  localparam int LINES = 16;
  localparam int RT_LINES = 4;
  localparam int LINE_BYTES = 64;
  localparam int WB_BUFS = 2;
  localparam int RQ_N = 64;
  localparam int WQ_N = 32;
  localparam int FILL_IDX = 56;
  localparam int ECCWB_IDX = 30;
  localparam longint ECC_BASE = 64'h7000_0000;
  localparam int WDLAT = 5;
  localparam int RDLAT = 12;

  // Clock and reset
  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  // DUT inputs
  logic csr_ecc_en;
  logic csr_bl32;
  logic csr_ecc_flush;
  logic txq_ecc_req_valid;
  logic txq_ecc_req_wr;
  logic [5:0] txq_ecc_req_idx;
  logic [27:0] txq_ecc_req_laddr;
  logic txq_ecc_req_rt;
  logic [2:0] txq_ecc_req_port;
  logic bnk_col_issue_valid;
  logic bnk_col_issue_wr;
  logic [5:0] bnk_col_issue_idx;
  logic bnk_wr_issue_valid;
  logic [6:0] bnk_wr_issue_wbl;
  logic [1:0] col_wsrc;
  logic dp_chk_pop;
  logic dp_wchk_valid;
  logic [1:0] dp_wchk_beat;
  logic dp_wchk_last;
  logic [1:0] dp_wchk_en;
  logic [15:0] dp_wchk_data;
  logic dp_ecc_wb_rd_en;
  logic dp_ecc_wb_rd_buf;
  logic [1:0] dp_ecc_wb_rd_beat;
  logic dp_fill_valid;
  logic [3:0] dp_fill_line;
  logic [1:0] dp_fill_beat;
  logic [127:0] dp_fill_data;
  logic dp_fill_err;
  logic qos_ird_ready;
  logic qos_iwr_ready;
  logic [3:0] csr_ecc_drain_after;

  // DUT outputs
  wire ecc_rsp_valid;
  wire ecc_rsp_wr;
  wire [5:0] ecc_rsp_idx;
  wire ecc_rsp_ok;
  wire ecc_rsp_ready;
  wire [3:0] ecc_rsp_line;
  wire [15:0] ecc_line_full;
  wire ecc_chk_valid;
  wire [63:0] ecc_chk_data;
  wire [27:0] ecc_chk_laddr;
  wire [2:0] ecc_chk_port;
  wire [127:0] ecc_wb_rd_data;
  wire ecc_ird_valid;
  wire [8:0] ecc_ird_tag;
  wire [27:0] ecc_ird_laddr;
  wire ecc_ird_eline;
  wire [1:0] ecc_ird_class;
  wire ecc_ird_rsv;
  wire ecc_iwr_valid;
  wire [1:0] ecc_iwr_src;
  wire [6:0] ecc_iwr_buf;
  wire [63:0] ecc_iwr_mask;
  wire [27:0] ecc_iwr_laddr;
  wire ecc_iwr_eline;
  wire [1:0] ecc_iwr_class;
  wire ecc_iwr_rsv;
  wire ecc_flush_busy;
  wire ecc_wb_drain;
  wire scrub_init_busy;
  wire scrub_init_done;
  wire scrub_wb_stale;

  ard_ecc u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_ecc_en       (csr_ecc_en),
      .csr_bl32         (csr_bl32),
      .csr_ecc_flush    (csr_ecc_flush),
      .ecc_flush_busy   (ecc_flush_busy),
      .csr_ecc_drain_after(csr_ecc_drain_after),
      .ecc_wb_drain     (ecc_wb_drain),
      .txq_ecc_req_valid(txq_ecc_req_valid),
      .txq_ecc_req_wr   (txq_ecc_req_wr),
      .txq_ecc_req_idx  (txq_ecc_req_idx),
      .txq_ecc_req_laddr(txq_ecc_req_laddr),
      .txq_ecc_req_rt   (txq_ecc_req_rt),
      .txq_ecc_req_port (txq_ecc_req_port),
      .ecc_rsp_valid    (ecc_rsp_valid),
      .ecc_rsp_wr       (ecc_rsp_wr),
      .ecc_rsp_idx      (ecc_rsp_idx),
      .ecc_rsp_ok       (ecc_rsp_ok),
      .ecc_rsp_ready    (ecc_rsp_ready),
      .ecc_rsp_line     (ecc_rsp_line),
      .ecc_line_full    (ecc_line_full),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr (bnk_col_issue_wr),
      .bnk_col_issue_idx(bnk_col_issue_idx),
      .bnk_wr_issue_valid(bnk_wr_issue_valid),
      .bnk_wr_issue_wbl (bnk_wr_issue_wbl),
      .col_wsrc         (col_wsrc),
      .ecc_chk_valid    (ecc_chk_valid),
      .ecc_chk_data     (ecc_chk_data),
      .ecc_chk_laddr    (ecc_chk_laddr),
      .ecc_chk_port     (ecc_chk_port),
      .dp_chk_pop       (dp_chk_pop),
      .dp_wchk_valid    (dp_wchk_valid),
      .dp_wchk_beat     (dp_wchk_beat),
      .dp_wchk_last     (dp_wchk_last),
      .dp_wchk_en       (dp_wchk_en),
      .dp_wchk_data     (dp_wchk_data),
      .dp_ecc_wb_rd_en  (dp_ecc_wb_rd_en),
      .dp_ecc_wb_rd_buf (dp_ecc_wb_rd_buf),
      .dp_ecc_wb_rd_beat(dp_ecc_wb_rd_beat),
      .ecc_wb_rd_data   (ecc_wb_rd_data),
      .dp_fill_valid    (dp_fill_valid),
      .dp_fill_line     (dp_fill_line),
      .dp_fill_beat     (dp_fill_beat),
      .dp_fill_data     (dp_fill_data),
      .dp_fill_err      (dp_fill_err),
      .ecc_ird_valid    (ecc_ird_valid),
      .ecc_ird_tag      (ecc_ird_tag),
      .ecc_ird_laddr    (ecc_ird_laddr),
      .ecc_ird_eline    (ecc_ird_eline),
      .ecc_ird_class    (ecc_ird_class),
      .ecc_ird_rsv      (ecc_ird_rsv),
      .qos_ird_ready    (qos_ird_ready),
      .ecc_iwr_valid    (ecc_iwr_valid),
      .ecc_iwr_src      (ecc_iwr_src),
      .ecc_iwr_buf      (ecc_iwr_buf),
      .ecc_iwr_mask     (ecc_iwr_mask),
      .ecc_iwr_laddr    (ecc_iwr_laddr),
      .ecc_iwr_eline    (ecc_iwr_eline),
      .ecc_iwr_class    (ecc_iwr_class),
      .ecc_iwr_rsv      (ecc_iwr_rsv),
      .qos_iwr_ready    (qos_iwr_ready),
      .csr_scrub_en     (1'b0),
      .csr_scrub_init   (1'b0),
      .csr_scrub_start  (27'd0),
      .csr_scrub_end    (27'd0),
      .csr_scrub_interval(24'd0),
      .map_data_limit   (34'(ECC_BASE)),
      .seq_running      (1'b1),
      .scrub_init_busy  (scrub_init_busy),
      .scrub_init_done  (scrub_init_done),
      .txq_wr_ins_valid (1'b0),
      .txq_wr_ins_laddr (28'd0),
      .scrub_wb_stale   (scrub_wb_stale),
      .txq_scrub_wb_drop(1'b0),
      .dp_scrub_rd_done (1'b0),
      .dp_scrub_rd_ce   (8'd0),
      .dp_scrub_rd_ue   (8'd0),
      .dp_scrub_wb_done (1'b0)
  );

  // ECC line address, in 32-byte units, of a data line
  function automatic longint ecc_line_of(input longint laddr);
    longint line = (ECC_BASE >> 5) + (laddr >> 3);
    return bl32 ? line & ~longint'(1) : line;
  endfunction

  //------------------------------------------------------------------
  // Checks
  //------------------------------------------------------------------

  int passed;
  int failed;
  bit trace;

  longint last_alloc = -10;
  longint last_free = -10;
  int prev_op_line = -1;
  longint cycle;
  longint max_cycles;
  int seed;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 30) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  //------------------------------------------------------------------
  // Independent model of the cache
  //------------------------------------------------------------------

  bit m_valid[LINES];
  longint m_tag[LINES];
  byte unsigned m_chk[LINES][LINE_BYTES];
  bit m_bval[LINES][LINE_BYTES];
  bit m_dirty[LINES][LINE_BYTES];
  longint m_dirty_at[LINES][LINE_BYTES];
  int m_pin[LINES];
  int m_gpin[LINES];
  bit m_fill[LINES];
  bit m_fill_class_rt[LINES];
  bit m_wbp[LINES];
  bit m_wbwr[LINES];
  bit m_rt_took[LINES];
  int m_vptr;
  bit m_buf_busy[WB_BUFS];
  byte unsigned m_buf_data[WB_BUFS][LINE_BYTES];
  bit m_buf_mask[WB_BUFS][LINE_BYTES];
  int m_buf_line[WB_BUFS];
  longint m_buf_ecc_line[WB_BUFS];

  // Requests and their expected responses, and internal requests the model expects
  typedef struct {
    bit wr;
    int idx;
    longint laddr;
    bit rt;
    int port;
  } req_t;

  // Idle dirty lines that a refused request may write back, as they stood at its second stage
  typedef struct {
    longint at;
    bit lines[LINES];
    longint tag[LINES];
    byte unsigned chk[LINES][LINE_BYTES];
    bit dirty[LINES][LINE_BYTES];
  } wb_offer_t;

  // One line of the model, kept so that a tentative grant can be taken back
  typedef struct {
    bit valid;
    longint tag;
    byte unsigned chk[LINE_BYTES];
    bit bval[LINE_BYTES];
    bit dirty[LINE_BYTES];
    int pin;
    int gpin;
    bit fill;
    bit fill_class_rt;
  } line_save_t;

  // The model's answer. Where the rule leaves the choice open, ok is only the model's guess, and the
  // design's answer is taken as long as must_grant and must_refuse allow it.
  typedef struct {
    bit ok;
    bit ready;
    bit hit;
    int line;
    bit must_grant;
    bit must_refuse;
    bit takes;
    bit limited;
    bit wb_hit;
    bit full;
    int taken;
    bit cands[LINES];
    bit offer[LINES];
    longint at;
    line_save_t save;
    bit fill_pushed;
    bit rt_took;
    int vptr_before;
  } rsp_t;
  req_t stage1_q[$];
  req_t stage2_q[$];
  rsp_t rsp_expect[$];
  req_t rsp_req[$];
  int fill_expect[$];
  int wb_expect[$];
  wb_offer_t wb_offers[$];

  // Counters of what the run exercised
  int n_hit;
  int n_miss_alloc;
  int n_refused;
  int n_dirty_victim;
  int n_reserve_refusal;
  int n_rt_reserve_use;
  int n_rt_write;
  int n_rt_write_over;
  int n_wb;
  int n_wb_hit;
  int n_redirty;
  int n_fill;
  int n_fill_err;
  int n_rd;
  int n_wr;
  int n_full_cycles;
  int n_taken_max;
  int n_alloc_moved;
  int n_open_refusal;
  int n_free_slot_offer;
  int n_drain_cycles;
  int n_drain_rise;

  // Refusals since the last write-back WR, for the drain request, where a refused real-time lookup
  // counts as many. The count is unknown during a flush, whose own slots refuse lookups that the drain
  // does not count, until a write-back WR clears it in both.
  int drain_refusals;
  bit drain_known;
  int drain_cond_hist;
  bit drain_prev;
  int stall_cycles;
  longint last_full_refusal = -1000;
  bit rsp_at_limit;

  // Access geometry: BL32 lines of 64 check bytes with 8 per access, BL16 lines of 32 with 4
  bit bl32 = 1;
  int line_bytes = 64;
  int acc_words = 8;
  int beats = 4;

  function automatic longint tag_of(input longint laddr);
    return bl32 ? (laddr >> 3) & ~longint'(1) : laddr >> 3;
  endfunction

  function automatic int ofs_of(input longint laddr);
    return bl32 ? int'(((laddr >> 1) & 7) << 3) : int'((laddr & 7) << 2);
  endfunction

  // Data line address of access sub (0 to 7) of ECC line t
  function automatic longint line_laddr(input int t, input int sub);
    return bl32 ? 28'h10_0000 + t * 16 + sub * 2 : 28'h10_0000 + t * 8 + sub;
  endfunction

  function automatic bit line_full(input int i);
    for (int b = 0; b < line_bytes; b++) if (!m_bval[i][b]) return 0;
    return 1;
  endfunction

  function automatic bit line_dirty(input int i);
    for (int b = 0; b < line_bytes; b++) if (m_dirty[i][b]) return 1;
    return 0;
  endfunction

  // State that a lookup decides on
  typedef struct {
    bit valid[LINES];
    longint tag[LINES];
    bit bval[LINES][LINE_BYTES];
    bit dirty[LINES];
    int pin[LINES];
    int gpin[LINES];
    bit fill[LINES];
    bit wbp[LINES];
    bit wbwr[LINES];
    int vptr;
    bit buf_busy[WB_BUFS];
  } view_t;

  function automatic view_t take_view();
    view_t v;
    for (int i = 0; i < LINES; i++) begin
      v.valid[i] = m_valid[i];
      v.tag[i] = m_tag[i];
      for (int b = 0; b < LINE_BYTES; b++) v.bval[i][b] = m_bval[i][b];
      v.dirty[i] = line_dirty(i);
      v.pin[i] = m_pin[i];
      v.gpin[i] = m_gpin[i];
      v.fill[i] = m_fill[i];
      v.wbp[i] = m_wbp[i];
      v.wbwr[i] = m_wbwr[i];
    end
    v.vptr = m_vptr;
    for (int b = 0; b < WB_BUFS; b++) v.buf_busy[b] = m_buf_busy[b];
    return v;
  endfunction

  view_t view_last;
  view_t view_stale;

  // A line is taken while a general request pins it, a check byte is dirty or its write-back is
  // outstanding. The write-back ends at its WR, which reaches the unit at T and at T+1, so the low
  // count drops the line from T and the high count from T+1.
  function automatic bit taken_in(input view_t v, input int i, input bit low);
    if (!v.valid[i]) return 0;
    if (v.gpin[i] > 0 || v.dirty[i]) return 1;
    return v.wbp[i] && !(low && v.wbwr[i]);
  endfunction

  function automatic int taken_count(input view_t v, input bit low);
    int n = 0;
    for (int i = 0; i < LINES; i++) if (taken_in(v, i, low)) n++;
    return n;
  endfunction

  function automatic bit idle_in(input view_t v, input int i);
    return v.pin[i] == 0 && !v.fill[i] && !v.wbp[i];
  endfunction

  // A line that a miss may allocate: idle, and invalid or clean
  function automatic bit free_in(input view_t v, input int i);
    return idle_in(v, i) && (!v.valid[i] || !v.dirty[i]);
  endfunction

  function automatic int free_buf();
    for (int b = 0; b < WB_BUFS; b++) if (!m_buf_busy[b]) return b;
    return -1;
  endfunction

  // The model's guess of the victim: an invalid line, else a clean one, each from the pointer
  function automatic int guess_victim(input rsp_t rsp, input int vptr, input view_t v);
    for (int kind = 0; kind < 2; kind++)
    for (int k = 0; k < LINES; k++) begin
      int i = (vptr + k) % LINES;
      if (rsp.cands[i] && (kind == 0) == !v.valid[i]) return i;
    end
    return -1;
  endfunction

  // Decide one lookup. Early is the state at the end of the cycle before the request, which the first
  // stage may pick its victim from, and late the state at the end of the request cycle. A choice is
  // forced only where both states force it: a general request that would take a thirteenth line is
  // refused, and a request is granted where a line is free in both states and the previous lookup took
  // no line that the first stage could have picked. A count taken from the early state plus the line of
  // the previous grant is also accepted, so a line freed in the request cycle may still be counted.
  // A real-time read or a write flagged real-time is never refused for the count, but such a write still
  // pins its line as taken, so the count can pass twelve.
  function automatic rsp_t lookup(input req_t r, input view_t early, input view_t late,
                                  input int prev_line);
    rsp_t rsp;
    int hit = -1;
    longint tag = tag_of(r.laddr);
    bit general = r.wr || !r.rt;
    bit limited = !r.rt;
    bit full_sure;
    bit room_sure;
    bit stable = 0;
    bit any_cand = 0;
    bit prev_conflict;
    int prev_took;
    rsp = '{default: 0};
    rsp.limited = limited;
    prev_took = prev_line >= 0 && taken_in(late, prev_line, 0) && !taken_in(early, prev_line, 0);
    rsp.line = -1;
    rsp.taken = taken_count(late, 1);
    full_sure = taken_count(early, 1) >= LINES - RT_LINES && rsp.taken >= LINES - RT_LINES;
    room_sure = taken_count(early, 0) + prev_took < LINES - RT_LINES && taken_count(late, 0) < LINES - RT_LINES;
    rsp.full = rsp.taken >= LINES - RT_LINES;
    for (int i = 0; i < LINES; i++) if (late.valid[i] && late.tag[i] == tag) hit = i;

    // Lines a refusal may write back
    rsp.at = cycle;
    for (int i = 0; i < LINES; i++) rsp.offer[i] = late.valid[i] && late.dirty[i] && idle_in(late, i);

    if (hit >= 0) begin
      rsp.hit = 1;
      rsp.line = hit;
      rsp.wb_hit = late.wbp[hit];
      rsp.takes = general && !taken_in(late, hit, 0);
      if (!limited || taken_in(late, hit, 1)) rsp.must_grant = 1;
      else if (rsp.takes && full_sure) rsp.must_refuse = 1;
      else if (room_sure) rsp.must_grant = 1;
      rsp.ok = !rsp.must_refuse && !(limited && rsp.full && !taken_in(late, hit, 1));
      if (!r.wr) begin
        rsp.ready = 1;
        for (int w = 0; w < acc_words; w++) if (!late.bval[hit][ofs_of(r.laddr)+w]) rsp.ready = 0;
      end
      return rsp;
    end

    rsp.takes = general;
    for (int i = 0; i < LINES; i++) begin
      rsp.cands[i] = free_in(late, i);
      if (rsp.cands[i]) any_cand = 1;
      if (rsp.cands[i] && free_in(early, i) && i != prev_line) stable = 1;
    end
    prev_conflict = prev_line >= 0 && free_in(early, prev_line);
    if (limited && full_sure) rsp.must_refuse = 1;
    else if (!any_cand) rsp.must_refuse = 1;
    else if (stable && !prev_conflict && (!limited || room_sure)) rsp.must_grant = 1;
    rsp.ok = rsp.must_grant || (!rsp.must_refuse && !(limited && rsp.full));
    if (rsp.ok) rsp.line = guess_victim(rsp, early.vptr, late);
    return rsp;
  endfunction

  function automatic line_save_t save_line(input int i);
    line_save_t s;
    s.valid = m_valid[i];
    s.tag = m_tag[i];
    for (int k = 0; k < LINE_BYTES; k++) begin
      s.chk[k] = m_chk[i][k];
      s.bval[k] = m_bval[i][k];
      s.dirty[k] = m_dirty[i][k];
    end
    s.pin = m_pin[i];
    s.gpin = m_gpin[i];
    s.fill = m_fill[i];
    s.fill_class_rt = m_fill_class_rt[i];
    return s;
  endfunction

  function automatic void restore_line(input int i, input line_save_t s);
    m_valid[i] = s.valid;
    m_tag[i] = s.tag;
    for (int k = 0; k < LINE_BYTES; k++) begin
      m_chk[i][k] = s.chk[k];
      m_bval[i][k] = s.bval[k];
      m_dirty[i][k] = s.dirty[k];
    end
    m_pin[i] = s.pin;
    m_gpin[i] = s.gpin;
    m_fill[i] = s.fill;
    m_fill_class_rt[i] = s.fill_class_rt;
  endfunction

  // Grant a lookup on its line: allocate on a miss, pin, and ask for a fill where a read needs one
  function automatic void apply_lookup(input req_t r, inout rsp_t rsp);
    bit general = r.wr || !r.rt;
    int i = rsp.line;
    rsp.save = save_line(i);
    rsp.vptr_before = m_vptr;
    rsp.fill_pushed = 0;
    rsp.rt_took = 0;

    // Mark a line that a real-time-flagged write adds to the taken lines
    if (r.wr && r.rt && !m_rt_took[i] &&
        !(rsp.hit && m_valid[i] && (m_gpin[i] > 0 || line_dirty(i) || m_wbp[i]))) begin
      m_rt_took[i] = 1;
      rsp.rt_took = 1;
    end
    if (!rsp.hit) begin
      m_valid[i] = 1;
      m_tag[i] = tag_of(r.laddr);
      for (int k = 0; k < LINE_BYTES; k++) begin
        m_bval[i][k]  = 0;
        m_dirty[i][k] = 0;
      end
      m_vptr = (i + 1) % LINES;
      last_alloc = cycle;
    end
    m_pin[i]++;
    if (general) m_gpin[i]++;
    if (!r.wr && !m_fill[i] && !line_full(i)) begin
      bit need = 0;
      for (int w = 0; w < acc_words; w++) if (!m_bval[i][ofs_of(r.laddr)+w]) need = 1;
      if (need) begin
        m_fill[i] = 1;
        m_fill_class_rt[i] = r.rt;
        fill_expect.push_back(i);
        rsp.fill_pushed = 1;
      end
    end
  endfunction

  // Record the lines that a refusal offers for write-back. An idle line cannot change before the answer
  // arrives, so its bytes are copied then.
  function automatic void record_offer(input rsp_t rsp);
    wb_offer_t o;
    bit any = 0;
    for (int i = 0; i < LINES; i++) if (rsp.offer[i]) any = 1;
    if (!any) return;
    o.at = rsp.at;
    for (int i = 0; i < LINES; i++) begin
      o.lines[i] = rsp.offer[i];
      o.tag[i] = m_tag[i];
      for (int b = 0; b < LINE_BYTES; b++) begin
        o.chk[i][b] = m_chk[i][b];
        o.dirty[i][b] = m_dirty[i][b];
      end
    end
    wb_offers.push_back(o);
  endfunction

  // Take back a tentative grant that the design did not make. A hit line may have taken check bytes,
  // fill beats or an RD since the grant, so only its pin and fill request are taken back. A line whose
  // write-back WR came in the meantime is then freed, as it would have been without the pin.
  function automatic void undo_lookup(input req_t r, input rsp_t rsp);
    if (rsp.hit) begin
      m_pin[rsp.line]--;
      if (r.wr || !r.rt) m_gpin[rsp.line]--;
      if (rsp.fill_pushed) begin
        m_fill[rsp.line] = rsp.save.fill;
        m_fill_class_rt[rsp.line] = rsp.save.fill_class_rt;
      end
      if (rsp.wb_hit && !m_wbp[rsp.line] && m_pin[rsp.line] == 0 && !m_fill[rsp.line] &&
          !line_dirty(rsp.line))
        m_valid[rsp.line] = 0;
    end else restore_line(rsp.line, rsp.save);
    if (rsp.rt_took) m_rt_took[rsp.line] = 0;
    m_vptr = rsp.vptr_before;
    if (rsp.fill_pushed)
      foreach (fill_expect[q])
        if (fill_expect[q] == rsp.line) begin
          fill_expect.delete(q);
          break;
        end
  endfunction

  // Start the write-back that the design reports from buffer b, matched to the latest refusal that
  // offered the line with the same dirty bytes
  function automatic void adopt_refusal_wb(input logic [27:0] laddr, input int b, input logic [63:0] mask);
    int line = -1;
    int pick = -1;
    int any = -1;
    for (int i = 0; i < LINES; i++) if (m_valid[i] && m_tag[i] == tag_of(laddr)) line = i;
    if (line < 0) begin
      check(0, $sformatf("write-back of ECC line 0x%0h, which the model does not hold", laddr));
      return;
    end
    for (int s = wb_offers.size() - 1; s >= 0 && pick < 0; s--)
    if (wb_offers[s].lines[line] && wb_offers[s].tag[line] == m_tag[line]) begin
      bit same = 1;
      if (any < 0) any = s;
      for (int k = 0; k < LINE_BYTES; k++) if (wb_offers[s].dirty[line][k] != mask[k]) same = 0;
      if (same) pick = s;
    end
    check(any >= 0, $sformatf(
          "write-back of line %0d (ECC line 0x%0h) that no refusal or free slot in the last 256 cycles offered",
          line, laddr));
    if (any >= 0 && pick < 0) begin
      logic [63:0] offered = '0;
      for (int k = 0; k < LINE_BYTES; k++) offered[k] = wb_offers[any].dirty[line][k];
      check(0, $sformatf(
            "write-back of line %0d carries mask 0x%016h, not the dirty bytes of the line at a refusal (0x%016h at cycle %0d)",
            line, mask, offered, wb_offers[any].at));
    end
    if (pick < 0) pick = any;
    m_buf_busy[b] = 1;
    m_buf_line[b] = line;
    m_buf_ecc_line[b] = m_tag[line];
    for (int k = 0; k < LINE_BYTES; k++) begin
      m_buf_data[b][k] = pick >= 0 ? wb_offers[pick].chk[line][k] : m_chk[line][k];
      m_buf_mask[b][k] = pick >= 0 ? wb_offers[pick].dirty[line][k] : m_dirty[line][k];
      if (m_buf_mask[b][k] && (pick < 0 || m_dirty_at[line][k] <= wb_offers[pick].at)) m_dirty[line][k] = 0;
    end
    if (pick >= 0) wb_offers.delete(pick);
    check(!m_wbp[line], $sformatf("second write-back of line %0d while its first is outstanding", line));
    m_wbp[line] = 1;
    m_vptr = (line + 1) % LINES;
    wb_expect.push_back(b);
    n_wb++;
    n_dirty_victim++;
    stall_cycles = 0;
    if (trace) $display("cycle %0d: write-back of line %0d from buffer %0d", cycle, line, b);
  endfunction

  // Start a write-back of line i into buffer b: copy, clear dirty bits, expect an ECCWB write
  function automatic void start_wb(input int i, input int b);
    m_buf_busy[b] = 1;
    m_buf_line[b] = i;
    m_buf_ecc_line[b] = m_tag[i];
    for (int k = 0; k < LINE_BYTES; k++) begin
      m_buf_data[b][k] = m_chk[i][k];
      m_buf_mask[b][k] = m_dirty[i][k];
      m_dirty[i][k] = 0;
    end
    m_wbp[i] = 1;
    wb_expect.push_back(b);
    n_wb++;
  endfunction

  //------------------------------------------------------------------
  // Testbench agents: queue entries, column issue, data path and the DRAM of the ECC region
  //------------------------------------------------------------------

  // Entry states
  localparam int E_FREE = 0;
  localparam int E_WANT = 1;
  localparam int E_ASKED = 2;
  localparam int E_PINNED = 3;
  localparam int E_ISSUED = 4;

  int rq_state[RQ_N];
  longint rq_laddr[RQ_N];
  bit rq_rt[RQ_N];
  int rq_port[RQ_N];
  int rq_line[RQ_N];
  bit rq_ready[RQ_N];
  int rq_wait[RQ_N];
  int wq_state[WQ_N];
  longint wq_laddr[WQ_N];
  bit wq_rt[WQ_N];
  int wq_line[WQ_N];
  int wq_wait[WQ_N];

  // Directed phases hold chosen entries from issue and read their lookup history
  bit rq_hold[RQ_N];
  int rq_refusals[RQ_N];
  longint rq_granted_at[RQ_N];
  bit wq_hold[WQ_N];
  int wq_refusals[WQ_N];
  longint wq_granted_at[WQ_N];

  // Check bytes the last write gave each data word, and the DRAM copy of the ECC region
  byte unsigned golden[longint];
  byte unsigned dram[longint];

  // Reads issued, in RD order, with the check bytes they must carry
  typedef struct {
    bit fill;
    longint laddr;
    longint issued;
    int port;
    byte unsigned chk_old[8];
    byte unsigned chk_new[8];
  } rd_rec_t;
  rd_rec_t rd_fifo[$];

  // Writes issued, waiting for their check-byte beats
  typedef struct {
    longint laddr;
    longint start;
  } wr_rec_t;
  wr_rec_t wr_fifo[$];

  // Fills accepted and fills whose RD issued, waiting for data
  typedef struct {
    int line;
    longint ecc_line;
    longint due;
    bit err;
  } fill_rec_t;
  fill_rec_t fill_wait[$];
  fill_rec_t fill_data[$];

  // Write-backs accepted, waiting for their WR, and WRs waiting for buffer reads
  typedef struct {
    int buf_index;
    longint start;
  } wb_rec_t;
  wb_rec_t wb_wait[$];
  wb_rec_t wb_read[$];
  int wb_read_beat;
  int wb_read_buf;
  bit wb_read_pending;
  int wb_read_expect_buf;
  int wb_read_expect_beat;

  // Stimulus settings
  int n_tags;
  int req_pct;
  int wr_pct;
  int rt_pct;
  int wr_rt_pct;
  int issue_pct;
  int fill_err_pct;
  int wb_delay_max;
  int wb_delay_min = 2;
  bit stop_requests;
  bit ticking;
  event ticked;
  bit wchk_full;
  longint wb_wr_log[$];

  function automatic byte unsigned dram_byte(input longint a);
    if (dram.exists(a)) return dram[a];
    return 8'(a * 8'h3b + 8'h11);
  endfunction

  function automatic logic [63:0] pack_bytes(input byte unsigned bytes[8]);
    logic [63:0] v;
    v = '0;
    for (int w = 0; w < acc_words; w++) v[w*8+:8] = bytes[w];
    return v;
  endfunction

  function automatic longint word_index(input longint laddr, input int w);
    return laddr * 4 + w;
  endfunction

  function automatic longint ecc_addr_of_word(input longint word);
    return ECC_BASE + word;
  endfunction

  function automatic byte unsigned golden_of(input longint word);
    if (golden.exists(word)) return golden[word];
    return dram_byte(ecc_addr_of_word(word));
  endfunction

  function automatic longint pick_laddr();
    return line_laddr($urandom_range(n_tags - 1), $urandom_range(7));
  endfunction

  // Issue pipeline state between T and T+1
  longint last_col;
  bit col_next_valid;
  bit col_next_wr;
  logic [5:0] col_next_idx;
  bit col_issue_fill;
  int col_issue_wb;
  int fill_data_beat;
  int wchk_beat;
  int wr_owner[$];
  byte unsigned m_buf_data_copy[WB_BUFS][LINE_BYTES];
  bit m_buf_mask_copy[WB_BUFS][LINE_BYTES];

  bit flushing;
  int buf_free_next = -1;

  // A write-back that the flush started: find its line by ECC address and copy it as the model would
  function automatic void adopt_flush_wb(input logic [27:0] laddr, input int b);
    int line = -1;
    for (int i = 0; i < LINES; i++) if (m_valid[i] && m_tag[i] == tag_of(laddr)) line = i;
    check(line >= 0 && m_pin[line] == 0 && !m_wbp[line] && !m_fill[line] && line_dirty(line), $sformatf(
          "flush write-back of ECC line 0x%0h: model line %0d is no dirty idle line", laddr, line));
    if (line >= 0) start_wb(line, b);
  endfunction

  // A read issues only once the check bytes of every issued write to its ECC line are in, as the queue's
  // ordering and the write latency guarantee
  function automatic bit write_pending(input longint laddr);
    foreach (wr_fifo[q]) if (tag_of(wr_fifo[q].laddr) == tag_of(laddr)) return 1;
    return 0;
  endfunction

  function automatic longint m_tag_ecc(input int i);
    return ecc_line_from_tag(m_tag[i]);
  endfunction

  function automatic longint ecc_line_from_tag(input longint tag);
    return ecc_line_of(tag << 3);
  endfunction

  // One cycle of the testbench at the falling edge: check registered outputs, drive inputs, update the model
  rsp_t pending_rsp[$];
  req_t pending_req[$];

  task automatic tick();
    req_t new_req;
    bit have_req = 0;
    bit col_used = 0;
    req_t decided_req;
    rsp_t decided_rsp;
    bit have_decision = 0;
    bit rd_issue = 0;
    int rd_issue_idx = -1;
    bit wr_issue = 0;
    int wr_issue_idx = -1;
    bit wb_issue = 0;
    int wb_issue_buf = -1;
    bit fill_issue = 0;
    bit fill_beat = 0;
    fill_rec_t fill_now;
    int fill_beat_no = 0;
    bit wchk_now = 0;
    int wchk_beat_no = 0;
    bit [1:0] wchk_en = 0;
    bit [15:0] wchk_bytes = 0;
    byte unsigned snap_before[8];

    // Free a write-back buffer the cycle after dp read its last beat
    if (buf_free_next >= 0) m_buf_busy[buf_free_next] = 0;
    buf_free_next = -1;

    // Keep the state at the end of the cycle before last, for a design whose second stage decides on it
    view_stale = view_last;
    view_last = take_view();

    // Check the response of the lookup decided in the previous cycle, and settle an open choice on the
    // design's answer
    rsp_at_limit = 0;
    if (ecc_rsp_valid) begin
      if (pending_rsp.size() == 0) check(0, "response without a request");
      else begin
        rsp_t e = pending_rsp.pop_front();
        req_t r = pending_req.pop_front();
        string kind = "miss";
        string what;
        if (e.hit && e.takes) kind = "hit on an untaken line";
        else if (e.hit) kind = "hit";
        what = $sformatf("%s idx %0d laddr 0x%0h rt %0d (%s, %0d lines taken)", r.wr ? "write" : "read",
                         r.idx, r.laddr, r.rt, kind, e.taken);
        check(ecc_rsp_wr == r.wr && ecc_rsp_idx == 6'(r.idx), $sformatf(
              "response echoes wr %0d idx %0d, expected %0d %0d", ecc_rsp_wr, ecc_rsp_idx, r.wr, r.idx));
        if (!ecc_rsp_ok && r.rt) drain_refusals = 15;
        else if (!ecc_rsp_ok && drain_refusals < 15) drain_refusals++;
        if (ecc_rsp_ok) begin
          check(!e.must_refuse, $sformatf("%s: granted, the model must refuse it", what));
          if (e.hit)
            check(ecc_rsp_line == 4'(e.line), $sformatf("%s: line %0d, model hit line %0d", what,
                                                        ecc_rsp_line, e.line));
          else
            check(e.cands[ecc_rsp_line], $sformatf("%s: allocated line %0d, which is not idle and clean",
                                                   what, ecc_rsp_line));
          if (e.ok && !e.hit && ecc_rsp_line != 4'(e.line)) begin
            undo_lookup(r, e);
            e.ok = 0;
            n_alloc_moved++;
          end
          if (!e.ok) begin
            if (!e.hit) e.line = ecc_rsp_line;

            // A hit that the model guessed refused keeps its line through a write-back WR of that cycle
            if (e.hit && !m_valid[e.line] && m_pin[e.line] == 0) m_valid[e.line] = 1;
            apply_lookup(r, e);
            e.ok = 1;
            view_last = take_view();
          end
          if (!r.wr)
            check(ecc_rsp_ready == e.ready, $sformatf("%s: ready %0d, model %0d", what, ecc_rsp_ready,
                                                      e.ready));
          if (e.full && !r.wr && r.rt) n_rt_reserve_use++;
          if (r.wr && r.rt) n_rt_write++;
          if (e.full && r.wr && r.rt && e.takes) n_rt_write_over++;
          if (e.hit) n_hit++;
          if (e.wb_hit) n_wb_hit++;
          else n_miss_alloc++;
        end else begin
          check(!e.must_grant, $sformatf("%s: refused, the model must grant it", what));
          if (e.ok) begin
            undo_lookup(r, e);
            e.ok = 0;
            view_last = take_view();
          end
          if (e.takes && e.full && e.limited) begin
            rsp_at_limit = 1;
            n_reserve_refusal++;
            last_full_refusal = cycle;
          end else n_refused++;
          if (!e.must_refuse) n_open_refusal++;
          record_offer(e);
        end
        if (r.wr) begin
          if (e.ok) begin
            wq_state[r.idx] = E_PINNED;
            wq_line[r.idx] = e.line;
            wq_wait[r.idx] = $urandom_range(6);
            wq_granted_at[r.idx] = cycle;
          end else begin
            wq_state[r.idx] = E_WANT;
            wq_refusals[r.idx]++;
          end
        end else begin
          if (e.ok) begin
            rq_state[r.idx] = E_PINNED;
            rq_line[r.idx] = e.line;
            rq_ready[r.idx] = e.ready;
            rq_wait[r.idx] = $urandom_range(6);
            rq_granted_at[r.idx] = cycle;
          end else begin
            rq_state[r.idx] = E_WANT;
            rq_refusals[r.idx]++;
          end
        end
      end
    end else begin
      check(pending_rsp.size() == 0, "response missing two cycles after a request");
      if (pending_rsp.size() != 0) begin
        rsp_t e = pending_rsp.pop_front();
        req_t r = pending_req.pop_front();
        if (e.ok) undo_lookup(r, e);
      end
    end
    while (wb_offers.size() > 0 && wb_offers[0].at < cycle - 256) void'(wb_offers.pop_front());

    // Check the full flags against the state at the end of the previous cycle; a flush invalidates
    // lines at times the model does not follow
    for (int i = 0; i < LINES; i++)
    if (!flushing && m_valid[i])
      check(ecc_line_full[i] == line_full(i), $sformatf(
            "line %0d full flag %0d, model full %0d", i, ecc_line_full[i], line_full(i)));

    // Update read readiness from the full flags
    for (int k = 0; k < RQ_N; k++)
    if (rq_state[k] == E_PINNED && !rq_ready[k] && ecc_line_full[rq_line[k]]) rq_ready[k] = 1;

    // Pick this cycle's column command, at most one every four cycles as with BL32: a pending
    // write-back, a fill, a write or a read
    if (cycle < last_col + 4) begin
    end else if (wb_wait.size() > 0 && cycle >= wb_wait[0].start && $urandom_range(99) < issue_pct) begin
      wb_issue = 1;
      wb_issue_buf = wb_wait[0].buf_index;
    end else if (fill_wait.size() > 0 && cycle >= fill_wait[0].due && $urandom_range(99) < issue_pct) begin
      fill_issue = 1;
    end else if ($urandom_range(99) < issue_pct) begin
      int start = $urandom_range(RQ_N + WQ_N - 1);
      for (int k = 0; k < RQ_N + WQ_N && !rd_issue && !wr_issue; k++) begin
        int e = (start + k) % (RQ_N + WQ_N);
        if (e < RQ_N) begin
          if (rq_state[e] == E_PINNED && rq_ready[e] && !rq_hold[e] && !write_pending(rq_laddr[e])) begin
            if (rq_wait[e] > 0) rq_wait[e]--;
            else begin
              rd_issue = 1;
              rd_issue_idx = e;
            end
          end
        end else if (wq_state[e-RQ_N] == E_PINNED && !wq_hold[e-RQ_N] && wr_fifo.size() < 8) begin
          if (wq_wait[e-RQ_N] > 0) wq_wait[e-RQ_N]--;
          else begin
            wr_issue = 1;
            wr_issue_idx = e - RQ_N;
          end
        end
      end
    end

    // Drive the issue: WR at T on bnk_wr_issue, every column command at T+1 on bnk_col_issue
    bnk_wr_issue_valid = wb_issue || wr_issue;
    bnk_wr_issue_wbl = wb_issue ? 7'(wb_issue_buf) : 7'd0;
    col_wsrc = wb_issue ? ARD_WSRC_ECCWB : ARD_WSRC_PORT;
    bnk_col_issue_valid = col_next_valid;
    bnk_col_issue_wr = col_next_wr;
    bnk_col_issue_idx = col_next_idx;
    col_next_valid = wb_issue || wr_issue || rd_issue || fill_issue;
    if (col_next_valid) last_col = cycle;
    col_next_wr = wb_issue || wr_issue;
    col_next_idx = wb_issue ? 6'(ECCWB_IDX) : wr_issue ? 6'(wr_issue_idx) :
        rd_issue ? 6'(rd_issue_idx) : 6'(FILL_IDX);

    // Record the commands whose T+1 is this cycle
    if (bnk_col_issue_valid && !bnk_col_issue_wr) begin
      rd_rec_t rec;
      int idx = bnk_col_issue_idx;
      rec.issued = cycle;
      if (col_issue_fill) begin
        rec.fill = 1;
        rec.laddr = 0;
        rec.port = 0;
      end else begin
        int line = rq_line[idx];
        rec.fill = 0;
        rec.laddr = rq_laddr[idx];
        rec.port = rq_port[idx];
        for (int w = 0; w < acc_words; w++) rec.chk_old[w] = m_chk[line][ofs_of(rec.laddr)+w];
        for (int w = 0; w < acc_words; w++) rec.chk_new[w] = rec.chk_old[w];
        for (int w = 0; w < acc_words; w++)
        check(m_bval[line][ofs_of(rec.laddr)+w], $sformatf(
              "read idx %0d issued with check byte %0d of line %0d invalid in the model", idx, w, line));
        rq_state[idx] = E_FREE;
        n_rd++;
      end
      rd_fifo.push_back(rec);
    end
    col_issue_fill = fill_issue;
    if (fill_issue) begin
      fill_rec_t f = fill_wait.pop_front();
      f.due = cycle + RDLAT;
      f.err = $urandom_range(99) < fill_err_pct;
      fill_data.push_back(f);
    end
    if (wr_issue) begin
      wr_rec_t w;
      w.laddr = wq_laddr[wr_issue_idx];
      w.start = cycle + WDLAT;
      wr_fifo.push_back(w);
      wq_state[wr_issue_idx] = E_ISSUED;
      n_wr++;
    end
    if (wb_issue) begin
      wb_rec_t w = wb_wait.pop_front();
      m_wbwr[m_buf_line[w.buf_index]] = 1;
      w.start = cycle + WDLAT - 3;
      wb_read.push_back(w);
    end

    // Drive fill data
    dp_fill_valid = 0;
    dp_fill_err = 0;
    if (fill_data.size() > 0 && cycle >= fill_data[0].due) begin
      fill_now = fill_data[0];
      fill_beat_no = fill_data_beat;
      dp_fill_valid = 1;
      dp_fill_line = 4'(fill_now.line);
      dp_fill_beat = 2'(fill_beat_no);
      dp_fill_err = fill_now.err && fill_beat_no == 1;
      for (int k = 0; k < 16; k++)
      dp_fill_data[k*8+:8] = dram_byte(fill_now.ecc_line * 32 + fill_beat_no * 16 + k);
      fill_beat = 1;
      fill_data_beat++;
      if (fill_data_beat == beats) begin
        fill_data_beat = 0;
        void'(fill_data.pop_front());
      end
    end

    // Drive check-byte beats of issued writes
    dp_wchk_valid = 0;
    if (wr_fifo.size() > 0 && cycle >= wr_fifo[0].start) begin
      wchk_now = 1;
      wchk_beat_no = wchk_beat;
      wchk_en = 2'($urandom_range(3));
      if ($urandom_range(3) == 0 || wchk_full) wchk_en = 2'b11;
      wchk_bytes = 16'($urandom);
      dp_wchk_valid = 1;
      dp_wchk_beat = 2'(wchk_beat_no);
      dp_wchk_last = wchk_beat_no == beats - 1;
      dp_wchk_en = wchk_en;
      dp_wchk_data = wchk_bytes;
      wchk_beat++;
    end

    // Pop the check FIFO with beat 0 of each burst, a few cycles after the RD
    dp_chk_pop = 0;
    if (ecc_chk_valid && rd_fifo.size() > 0 && cycle >= rd_fifo[0].issued + RDLAT) begin
      rd_rec_t rec = rd_fifo.pop_front();
      dp_chk_pop = 1;
      if (!rec.fill) begin
        bit ok = 1;
        for (int w = 0; w < acc_words; w++) begin
          byte unsigned seen = ecc_chk_data[w*8+:8];
          if (seen != rec.chk_old[w] && seen != rec.chk_new[w]) ok = 0;
        end
        check(ok, $sformatf("check bytes of read 0x%0h: 0x%016h, model 0x%016h", rec.laddr,
                            ecc_chk_data, pack_bytes(rec.chk_new)));
        check(ecc_chk_laddr == 28'(rec.laddr) && ecc_chk_port == 3'(rec.port), $sformatf(
              "check FIFO head laddr 0x%0h port %0d, expected 0x%0h port %0d", ecc_chk_laddr,
              ecc_chk_port, rec.laddr, rec.port));
      end
    end else if (ecc_chk_valid && rd_fifo.size() == 0) begin
      check(0, "check FIFO holds an entry for no issued RD");
    end else if (!ecc_chk_valid && rd_fifo.size() > 0 && cycle >= rd_fifo[0].issued + 2) begin
      check(0, $sformatf("check FIFO empty two cycles after the RD at cycle %0d", rd_fifo[0].issued));
    end

    // Drive write-back buffer reads
    dp_ecc_wb_rd_en = 0;
    if (wb_read_pending) begin
      int b = wb_read_expect_buf;
      for (int k = 0; k < 16; k++)
      if (m_buf_mask_copy[b][wb_read_expect_beat*16+k])
        check(ecc_wb_rd_data[k*8+:8] == m_buf_data_copy[b][wb_read_expect_beat*16+k], $sformatf(
              "write-back buffer %0d beat %0d byte %0d: 0x%02h, model 0x%02h", b, wb_read_expect_beat,
              k, ecc_wb_rd_data[k*8+:8], m_buf_data_copy[b][wb_read_expect_beat*16+k]));
      wb_read_pending = 0;
    end
    if (wb_read.size() > 0 && cycle >= wb_read[0].start) begin
      dp_ecc_wb_rd_en = 1;
      dp_ecc_wb_rd_buf = wb_read[0].buf_index[0];
      dp_ecc_wb_rd_beat = 2'(wb_read_beat);
      wb_read_pending = 1;
      wb_read_expect_buf = wb_read[0].buf_index;
      wb_read_expect_beat = wb_read_beat;
      wb_read_beat++;
      if (wb_read_beat == beats) begin
        wb_read_beat = 0;
        buf_free_next = wb_read[0].buf_index;
        void'(wb_read.pop_front());
      end
    end

    // Accept internal requests
    qos_ird_ready = $urandom_range(3) != 0;
    qos_iwr_ready = $urandom_range(3) != 0;
    if (ecc_ird_valid && qos_ird_ready) begin
      int pos = -1;
      foreach (fill_expect[q]) if (pos < 0 && fill_expect[q] == int'(ecc_ird_tag[3:0])) pos = q;
      if (pos < 0) check(0, $sformatf("fill request with tag 0x%0h not expected", ecc_ird_tag));
      else begin
        int i = fill_expect[pos];
        fill_rec_t f;
        fill_expect.delete(pos);
        check(ecc_ird_tag == {ARD_TAG_ECCFILL, 7'(i)} && ecc_ird_eline && ecc_ird_rsv &&
              tag_of(ecc_ird_laddr) == m_tag[i], $sformatf(
              "fill request tag 0x%0h laddr 0x%0h eline %0d rsv %0d, model line %0d of ECC tag 0x%0h",
              ecc_ird_tag, ecc_ird_laddr, ecc_ird_eline, ecc_ird_rsv, i, m_tag[i]));
        if (m_fill_class_rt[i]) check(ecc_ird_class == ARD_CLASS_RT, "fill of a real-time read has class RT");
        f.line = i;
        f.ecc_line = m_tag_ecc(i);
        f.due = cycle + $urandom_range(2, 20);
        fill_wait.push_back(f);
        n_fill++;
      end
    end
    // Take a new write-back when it is first offered: the design chooses its line
    if (ecc_iwr_valid && ecc_iwr_buf < WB_BUFS && !m_buf_busy[ecc_iwr_buf]) begin
      if (flushing) adopt_flush_wb(ecc_iwr_laddr, ecc_iwr_buf);
      else adopt_refusal_wb(ecc_iwr_laddr, ecc_iwr_buf, ecc_iwr_mask);
    end
    if (ecc_iwr_valid && qos_iwr_ready) begin
      int pos = -1;
      foreach (wb_expect[q]) if (pos < 0 && wb_expect[q] == int'(ecc_iwr_buf)) pos = q;
      if (pos < 0) check(0, $sformatf("write-back request from buffer %0d not expected", ecc_iwr_buf));
      else begin
        int b = wb_expect[pos];
        wb_rec_t w;
        bit mask_ok = 1;
        wb_expect.delete(pos);
        for (int k = 0; k < LINE_BYTES; k++) if (ecc_iwr_mask[k] != m_buf_mask[b][k]) mask_ok = 0;
        check(ecc_iwr_src == ARD_WSRC_ECCWB && ecc_iwr_buf == 7'(b) && mask_ok && ecc_iwr_eline &&
              ecc_iwr_rsv && tag_of(ecc_iwr_laddr) == m_buf_ecc_line[b], $sformatf(
              "write-back src %0d buf %0d mask 0x%016h laddr 0x%0h eline %0d rsv %0d, model buf %0d ECC tag 0x%0h",
              ecc_iwr_src, ecc_iwr_buf, ecc_iwr_mask, ecc_iwr_laddr, ecc_iwr_eline, ecc_iwr_rsv, b,
              m_buf_ecc_line[b]));
        check(ecc_iwr_class == ARD_CLASS_LL || ecc_iwr_class == ARD_CLASS_RT, $sformatf(
              "write-back from buffer %0d queued with class %0d, not low-latency or real-time", b, ecc_iwr_class));
        w.buf_index = b;
        w.start = cycle + $urandom_range(wb_delay_min, wb_delay_max);
        wb_wait.push_back(w);
        for (int k = 0; k < LINE_BYTES; k++) begin
          m_buf_data_copy[b][k] = m_buf_data[b][k];
          m_buf_mask_copy[b][k] = m_buf_mask[b][k];
        end
      end
    end

    // Make a lookup request for one waiting entry
    txq_ecc_req_valid = 0;
    if (!stop_requests && $urandom_range(99) < req_pct) begin
      int start = $urandom_range(RQ_N + WQ_N - 1);
      for (int k = 0; k < RQ_N + WQ_N && !have_req; k++) begin
        int e = (start + k) % (RQ_N + WQ_N);
        if (e < RQ_N && e < FILL_IDX && rq_state[e] == E_WANT) begin
          new_req.wr = 0;
          new_req.idx = e;
          new_req.laddr = rq_laddr[e];
          new_req.rt = rq_rt[e];
          new_req.port = rq_port[e];
          rq_state[e] = E_ASKED;
          have_req = 1;
        end else if (e >= RQ_N && e - RQ_N < ECCWB_IDX && wq_state[e-RQ_N] == E_WANT) begin
          new_req.wr = 1;
          new_req.idx = e - RQ_N;
          new_req.laddr = wq_laddr[e-RQ_N];
          new_req.rt = wq_rt[e-RQ_N];
          new_req.port = 0;
          wq_state[e-RQ_N] = E_ASKED;
          have_req = 1;
        end
      end
    end
    if (have_req) begin
      txq_ecc_req_valid = 1;
      txq_ecc_req_wr = new_req.wr;
      txq_ecc_req_idx = 6'(new_req.idx);
      txq_ecc_req_laddr = 28'(new_req.laddr);
      txq_ecc_req_rt = new_req.rt;
      txq_ecc_req_port = 3'(new_req.port);
    end

    // Decide the lookup that reaches its second stage in this cycle, against the state before this cycle
    if (stage1_q.size() > 0) begin
      decided_req = stage1_q.pop_front();
      decided_rsp = lookup(decided_req, view_stale, take_view(), prev_op_line);
      have_decision = 1;
      if (trace)
        $display("cycle %0d: lookup %s idx %0d laddr 0x%0h rt %0d: ok %0d hit %0d ready %0d line %0d taken %0d must grant %0d refuse %0d",
                 cycle, decided_req.wr ? "write" : "read", decided_req.idx, decided_req.laddr,
                 decided_req.rt, decided_rsp.ok, decided_rsp.hit, decided_rsp.ready, decided_rsp.line,
                 decided_rsp.taken, decided_rsp.must_grant, decided_rsp.must_refuse);
    end
    if (have_req) stage1_q.push_back(new_req);

    // Offer the idle dirty lines to a slot with no lookup while more than twelve lines are taken and no
    // write-back is outstanding. The unit judges on a registered count, so either state may decide.
    if (!have_decision && !flushing) begin
      view_t now_view = take_view();
      bit none_out = 1;
      for (int i = 0; i < LINES; i++) if (now_view.wbp[i]) none_out = 0;
      if (none_out && (taken_count(view_stale, 1) > LINES - RT_LINES ||
                       taken_count(now_view, 1) > LINES - RT_LINES)) begin
        rsp_t slot;
        slot = '{default: 0};
        slot.at = cycle;
        for (int i = 0; i < LINES; i++)
        slot.offer[i] = now_view.valid[i] && now_view.dirty[i] && idle_in(now_view, i);
        record_offer(slot);
        n_free_slot_offer++;
      end
    end

    // Check the drain request, which follows refusals and outstanding write-backs by a few cycles
    begin
      bit wb_out = 0;
      int limit = csr_ecc_drain_after == 0 ? 1 : int'(csr_ecc_drain_after);
      for (int i = 0; i < LINES; i++) if (m_wbp[i]) wb_out = 1;
      if (flushing) drain_known = 0;
      drain_cond_hist = ((drain_cond_hist << 1) | int'(drain_refusals >= limit && wb_out)) & 8'hFF;
      if (drain_known && drain_cond_hist == 8'hFF)
        check(ecc_wb_drain, $sformatf("no drain request after %0d refusals with a write-back outstanding",
                                      drain_refusals));
      if (drain_known && drain_cond_hist == 0)
        check(!ecc_wb_drain, $sformatf("drain request with %0d refusals (limit %0d), write-back outstanding %0d",
                                       drain_refusals, limit, wb_out));
      if (ecc_wb_drain) n_drain_cycles++;
      if (ecc_wb_drain && !drain_prev) n_drain_rise++;
      drain_prev = ecc_wb_drain;
    end

    // Apply this cycle's events to the model: fill data, check-byte beats, pins, write-back ends
    if (fill_beat && !fill_now.err) begin
      for (int k = 0; k < 16; k++) begin
        int b = fill_beat_no * 16 + k;
        if (!m_bval[fill_now.line][b]) m_chk[fill_now.line][b] = dp_fill_data[k*8+:8];
      end
    end
    if (fill_beat && fill_beat_no == beats - 1) begin
      if (fill_now.err) begin
        fill_expect.push_back(fill_now.line);
        n_fill_err++;
      end else begin
        for (int b = 0; b < line_bytes; b++) m_bval[fill_now.line][b] = 1;
        m_fill[fill_now.line] = 0;
      end
    end
    if (wchk_now) begin
      wr_rec_t w = wr_fifo[0];
      int idx = wr_owner[0];
      int line = wq_line[idx];
      for (int k = 0; k < 2; k++)
      if (wchk_en[k]) begin
        int b = ofs_of(w.laddr) + wchk_beat_no * 2 + k;
        if (m_wbp[line] && !m_dirty[line][b]) n_redirty++;
        m_chk[line][b] = wchk_bytes[k*8+:8];
        m_bval[line][b] = 1;
        m_dirty[line][b] = 1;
        m_dirty_at[line][b] = cycle;
        golden[word_index(w.laddr, wchk_beat_no * 2 + k)] = wchk_bytes[k*8+:8];
      end
      if (wchk_beat_no == beats - 1) begin
        m_pin[line]--;
        m_gpin[line]--;
        wq_state[idx] = E_FREE;
        void'(wr_fifo.pop_front());
        void'(wr_owner.pop_front());
        wchk_beat = 0;
      end
    end
    if (wr_issue) wr_owner.push_back(wr_issue_idx);

    // Snapshot after the check-byte beats, for a read whose T+1 is this cycle
    if (bnk_col_issue_valid && !bnk_col_issue_wr && !rd_fifo[$].fill) begin
      int line = rq_line[bnk_col_issue_idx];
      for (int w = 0; w < acc_words; w++) begin
        rd_fifo[$].chk_new[w] = m_chk[line][ofs_of(rd_fifo[$].laddr)+w];
        check(rd_fifo[$].chk_new[w] == golden_of(word_index(rd_fifo[$].laddr, w)), $sformatf(
              "model line %0d byte %0d disagrees with the last written check byte", line, w));
      end
      m_pin[line]--;
      if (!rq_rt[bnk_col_issue_idx]) m_gpin[line]--;
    end

    // Apply the decided lookup
    prev_op_line = -1;
    if (have_decision) begin
      if (decided_rsp.ok) apply_lookup(decided_req, decided_rsp);
      pending_rsp.push_back(decided_rsp);
      pending_req.push_back(decided_req);
      if (decided_rsp.ok) prev_op_line = decided_rsp.line;
    end

    // End a write-back at its WR's T+1: free the line only if unpinned and clean after this cycle
    if (bnk_col_issue_valid && bnk_col_issue_wr && col_issue_wb >= 0) begin
      int b = col_issue_wb;
      int line = m_buf_line[b];
      for (int k = 0; k < LINE_BYTES; k++)
      if (m_buf_mask[b][k]) dram[ecc_line_from_tag(m_buf_ecc_line[b]) * 32 + k] = m_buf_data[b][k];
      m_wbp[line] = 0;
      m_wbwr[line] = 0;
      drain_refusals = 0;
      drain_known = !flushing;
      drain_cond_hist = 8'h55;
      wb_wr_log.push_back(cycle);
      if (wb_wr_log.size() > 64) void'(wb_wr_log.pop_front());
      if (m_pin[line] == 0 && !line_dirty(line)) begin
        m_valid[line] = 0;
        last_free = cycle;
      end
      if (trace)
        $display("cycle %0d: write-back of line %0d from buffer %0d at its WR: pins %0d dirty %0d, %s",
                 cycle, line, b, m_pin[line], line_dirty(line), m_valid[line] ? "kept" : "freed");
    end
    col_issue_wb = wb_issue ? wb_issue_buf : -1;

    // Count the taken lines after every update of this cycle
    begin
      view_t now = take_view();
      int taken = taken_count(now, 1);
      int rt_extra = 0;
      bit idle_dirty = 0;

      // Allow one line over twelve for each line still taken since a real-time-flagged write took it
      for (int i = 0; i < LINES; i++)
      if (!taken_in(now, i, 1)) m_rt_took[i] = 0;
      else if (m_rt_took[i]) rt_extra++;
      check(taken <= LINES - RT_LINES + rt_extra, $sformatf(
            "%0d lines taken, more than %0d and %0d taken by real-time-flagged writes", taken,
            LINES - RT_LINES, rt_extra));
      if (taken > n_taken_max) n_taken_max = taken;
      if (taken >= LINES - RT_LINES) n_full_cycles++;

      // A refusal at twelve taken lines must lead to a write-back while an idle dirty line and a buffer
      // are free
      for (int i = 0; i < LINES; i++) if (now.valid[i] && now.dirty[i] && idle_in(now, i)) idle_dirty = 1;
      if (taken >= LINES - RT_LINES && idle_dirty && free_buf() >= 0 && cycle - last_full_refusal < 16)
        stall_cycles++;
      else stall_cycles = 0;
      check(stall_cycles < 64, $sformatf(
            "twelve lines taken, requests refused and an idle dirty line, but no write-back for %0d cycles",
            stall_cycles));
      if (stall_cycles >= 64) stall_cycles = 0;
    end
  endtask


  //------------------------------------------------------------------
  // Sequences
  //------------------------------------------------------------------

  // Fill free entries with new work
  task automatic refill_entries(input int reads, input int writes);
    int added_r = 0;
    int added_w = 0;
    for (int k = 0; k < FILL_IDX && added_r < reads; k++)
    if (rq_state[k] == E_FREE && $urandom_range(3) == 0) begin
      rq_state[k] = E_WANT;
      rq_laddr[k] = pick_laddr();
      rq_rt[k] = $urandom_range(99) < rt_pct;
      rq_port[k] = $urandom_range(7);
      added_r++;
    end
    for (int k = 0; k < ECCWB_IDX && added_w < writes; k++)
    if (wq_state[k] == E_FREE && $urandom_range(3) == 0) begin
      wq_state[k] = E_WANT;
      wq_laddr[k] = pick_laddr();
      wq_rt[k] = $urandom_range(99) < wr_rt_pct;
      added_w++;
    end
  endtask

  function automatic bit all_idle();
    for (int k = 0; k < RQ_N; k++) if (rq_state[k] != E_FREE) return 0;
    for (int k = 0; k < WQ_N; k++) if (wq_state[k] != E_FREE) return 0;
    return stage1_q.size() == 0 && pending_rsp.size() == 0 && fill_expect.size() == 0 &&
        fill_wait.size() == 0 && fill_data.size() == 0 && wr_fifo.size() == 0 &&
        wb_expect.size() == 0 && wb_wait.size() == 0 && wb_read.size() == 0 && rd_fifo.size() == 0;
  endfunction

  task automatic run_phase(input string name, input int cycles, input int reads, input int writes);
    $display("cycle %0d: phase %s: %0d cycles, %0d ECC lines in use", cycle, name, cycles, n_tags);
    stop_requests = 0;
    for (int c = 0; c < cycles; c++) begin
      if (c % 4 == 0) refill_entries(reads, writes);
      @(ticked);
    end
    drain(name);
  endtask

  task automatic drain(input string name);
    int c = 0;
    while (!all_idle() && c < 20000) begin
      @(ticked);
      c++;
    end
    check(all_idle(), $sformatf("%s drains within 20000 cycles", name));
    $display("cycle %0d: %s drained: %0d hits (%0d during write-back), %0d allocations, %0d write-backs on refusals, %0d other refusals, %0d refusals at twelve taken lines, %0d fills (%0d with errors), %0d write-backs, %0d re-dirtied bytes, %0d RD, %0d WR; %0d passed, %0d failed",
             cycle, name, n_hit, n_wb_hit, n_miss_alloc, n_dirty_victim, n_refused, n_reserve_refusal,
             n_fill, n_fill_err, n_wb, n_redirty, n_rd, n_wr, passed, failed);
  endtask

  // Flush, then compare the DRAM copy of every written check byte with the last written value
  task automatic flush_and_audit(input string name);
    int c = 0;
    int bad = 0;
    flushing = 1;
    csr_ecc_flush = 1;
    @(ticked);
    csr_ecc_flush = 0;
    @(ticked);
    while ((ecc_flush_busy || !all_idle()) && c < 20000) begin
      @(ticked);
      c++;
    end
    check(!ecc_flush_busy, $sformatf("%s: flush ends", name));
    flushing = 0;
    for (int i = 0; i < LINES; i++)
    if (m_valid[i] && m_pin[i] == 0 && !m_wbp[i] && !line_dirty(i)) m_valid[i] = 0;
    foreach (golden[w]) begin
      byte unsigned stored = dram_byte(ecc_addr_of_word(w));
      if (stored != golden[w]) begin
        bad++;
        if (bad <= 4)
          $display("word 0x%0h: DRAM check byte 0x%02h, last written 0x%02h", w, stored, golden[w]);
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d written check bytes reached the DRAM copy wrongly", name, bad,
                              golden.size()));
    for (int i = 0; i < LINES; i++) check(!line_dirty(i), $sformatf("%s: line %0d clean after the flush", name, i));
  endtask

  // Reset the unit and the model, and select the burst length
  task automatic restart(input bit use_bl32);
    ticking = 0;
    @(negedge clk);
    rst_n = 0;
    bl32 = use_bl32;
    csr_bl32 = use_bl32;
    line_bytes = use_bl32 ? 64 : 32;
    acc_words = use_bl32 ? 8 : 4;
    beats = use_bl32 ? 4 : 2;
    for (int i = 0; i < LINES; i++) begin
      m_valid[i] = 0;
      m_pin[i] = 0;
      m_gpin[i] = 0;
      m_fill[i] = 0;
      m_wbp[i] = 0;
      m_wbwr[i] = 0;
      m_rt_took[i] = 0;
      for (int k = 0; k < LINE_BYTES; k++) begin
        m_bval[i][k]  = 0;
        m_dirty[i][k] = 0;
      end
    end
    for (int b = 0; b < WB_BUFS; b++) m_buf_busy[b] = 0;
    wb_offers.delete();
    drain_refusals = 0;
    drain_known = 1;
    drain_cond_hist = 0;
    drain_prev = 0;
    m_vptr = 0;
    col_issue_wb = -1;
    col_next_valid = 0;
    last_col = -10;
    prev_op_line = -1;
    buf_free_next = -1;
    wchk_beat = 0;
    fill_data_beat = 0;
    wb_read_beat = 0;
    view_last = take_view();
    view_stale = view_last;
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (3) @(negedge clk);
    @(posedge clk);
    ticking = 1;
    $display("cycle %0d: restarted with %s", cycle, use_bl32 ? "BL32" : "BL16");
  endtask

  // Directed helpers
  task automatic step(input int n);
    repeat (n) @(ticked);
  endtask

  function automatic int model_taken();
    return taken_count(take_view(), 1);
  endfunction

  function automatic int model_dirty_lines();
    int n = 0;
    for (int i = 0; i < LINES; i++) if (m_valid[i] && line_dirty(i)) n++;
    return n;
  endfunction

  function automatic void want_read(input int k, input longint laddr, input bit rt, input bit hold);
    rq_state[k] = E_WANT;
    rq_laddr[k] = laddr;
    rq_rt[k] = rt;
    rq_port[k] = k % 8;
    rq_hold[k] = hold;
    rq_refusals[k] = 0;
    rq_granted_at[k] = -1;
  endfunction

  function automatic void want_write(input int k, input longint laddr, input bit hold);
    wq_state[k] = E_WANT;
    wq_laddr[k] = laddr;
    wq_rt[k] = 0;
    wq_hold[k] = hold;
    wq_refusals[k] = 0;
    wq_granted_at[k] = -1;
  endfunction

  // Write-back WRs seen after a cycle and no later than another
  function automatic bit wb_wr_between(input longint after, input longint upto);
    foreach (wb_wr_log[q]) if (wb_wr_log[q] > after && wb_wr_log[q] <= upto) return 1;
    return 0;
  endfunction

  // Wait for an entry's first answer, then for its grant
  task automatic wait_answer(input bit wr, input int k, input int limit, input bit grant, input string what);
    int c = 0;
    while (c < limit) begin
      if (wr && (wq_granted_at[k] >= 0 || (!grant && wq_refusals[k] > 0))) break;
      if (!wr && (rq_granted_at[k] >= 0 || (!grant && rq_refusals[k] > 0))) break;
      step(1);
      c++;
    end
    check(c < limit, $sformatf("%s: %s within %0d cycles", what, grant ? "granted" : "answered", limit));
  endtask

  task automatic wait_idle(input string what);
    int c = 0;
    while (!all_idle() && c < 5000) begin
      step(1);
      c++;
    end
    check(all_idle(), $sformatf("%s: entries finish within 5000 cycles", what));
  endtask

  // Write new ECC lines one at a time until the model counts the given number of taken lines
  task automatic make_taken(input int target, inout int next_tag);
    int c = 0;
    while (model_taken() < target && c < 20) begin
      want_write(0, line_laddr(next_tag, 0), 0);
      next_tag++;
      wait_idle("write of a new line");
      c++;
    end
    check(model_taken() == target, $sformatf("%0d lines taken, %0d wanted", model_taken(), target));
  endtask

  // Directed: the limit of twelve taken lines
  task automatic directed_taken_limit();
    int next_tag = 200;
    int rt_tag;
    int wb_before;
    longint refused_at;
    $display("cycle %0d: directed ecc_taken_limit", cycle);
    req_pct = 100;
    issue_pct = 100;
    rt_pct = 0;
    fill_err_pct = 0;
    wb_delay_max = 12;
    wchk_full = 1;

    // Make twelve lines dirty
    make_taken(LINES - RT_LINES, next_tag);
    check(model_dirty_lines() == LINES - RT_LINES, $sformatf("%0d dirty lines after twelve writes",
                                                             model_dirty_lines()));

    // Grant a real-time read at once, with no write-back
    $display("cycle %0d: real-time read with twelve dirty lines", cycle);
    wb_before = n_wb;
    rt_tag = next_tag++;
    want_read(0, line_laddr(rt_tag, 0), 1, 1);
    wait_answer(0, 0, 200, 0, "real-time read at twelve taken lines");
    check(rq_granted_at[0] >= 0 && rq_refusals[0] == 0, $sformatf(
          "real-time read at twelve taken lines granted at its first lookup (%0d refusals)", rq_refusals[0]));
    step(40);
    check(n_wb == wb_before, "no write-back started for the real-time read");
    check(model_taken() == LINES - RT_LINES, "the real-time read takes no line");

    // Refuse a write hit on the line that the held real-time read pins
    $display("cycle %0d: write hit on a line pinned by a real-time read, twelve lines taken", cycle);
    want_write(1, line_laddr(rt_tag, 4), 0);
    wait_answer(1, 1, 200, 0, "write hit on the real-time line");
    check(wq_refusals[1] > 0 && wq_granted_at[1] < 0, "write hit on the real-time line refused at twelve taken lines");
    refused_at = cycle;
    wait_answer(1, 1, 3000, 1, "write hit on the real-time line");
    check(n_wb > wb_before, "a write-back started for the refused write");
    check(wb_wr_between(refused_at - 3, wq_granted_at[1]), "the write was granted after a write-back's WR");
    check(wq_line[1] == rq_line[0], $sformatf("the write hit line %0d of the real-time read (line %0d)",
                                             wq_line[1], rq_line[0]));
    rq_hold[0] = 0;
    wait_idle("write hit on the real-time line");

    // Refuse a write hit on a clean idle line that no general request pins
    make_taken(LINES - RT_LINES, next_tag);
    $display("cycle %0d: write hit on a clean untaken line, twelve lines taken", cycle);
    rt_tag = next_tag++;
    want_read(2, line_laddr(rt_tag, 0), 1, 0);
    wait_idle("real-time read of a new line");
    check(model_taken() == LINES - RT_LINES, "the finished real-time read leaves twelve lines taken");
    wb_before = n_wb;
    want_write(2, line_laddr(rt_tag, 6), 0);
    wait_answer(1, 2, 200, 0, "write hit on a clean untaken line");
    check(wq_refusals[2] > 0 && wq_granted_at[2] < 0, "write hit on a clean untaken line refused at twelve taken lines");
    refused_at = cycle;
    wait_answer(1, 2, 3000, 1, "write hit on a clean untaken line");
    check(n_wb > wb_before && wb_wr_between(refused_at - 3, wq_granted_at[2]),
          "the write was granted after a write-back's WR");
    wait_idle("write hit on a clean untaken line");

    // Refuse a best-effort read miss, write a line back and grant the read after its WR
    make_taken(LINES - RT_LINES, next_tag);
    $display("cycle %0d: best-effort read miss, twelve lines dirty", cycle);
    wb_before = n_wb;
    want_read(3, line_laddr(next_tag++, 0), 0, 0);
    wait_answer(0, 3, 200, 0, "best-effort read miss");
    check(rq_refusals[3] > 0 && rq_granted_at[3] < 0, "best-effort read miss refused at twelve taken lines");
    refused_at = cycle;
    wait_answer(0, 3, 3000, 1, "best-effort read miss");
    check(n_wb > wb_before, "a write-back started for the refused read");
    check(wb_wr_between(refused_at - 3, rq_granted_at[3]), "the read was granted after a write-back's WR");
    wait_idle("best-effort read miss");
    flush_and_audit("taken limit");

    // Grant a write hit on a real-time read's line below the limit, which then takes the line
    make_taken(8, next_tag);
    $display("cycle %0d: write hit on a real-time read's line, eight lines taken", cycle);
    rt_tag = next_tag++;
    want_read(4, line_laddr(rt_tag, 0), 1, 1);
    wait_answer(0, 4, 200, 1, "real-time read of a new line");
    check(model_taken() == 8, "the real-time read takes no line");
    want_write(3, line_laddr(rt_tag, 2), 1);
    wait_answer(1, 3, 200, 0, "write hit on the real-time line below the limit");
    check(wq_granted_at[3] >= 0 && wq_refusals[3] == 0 && wq_line[3] == rq_line[4],
          "write hit on the real-time line granted at its first lookup below the limit");
    check(model_taken() == 9, $sformatf("the write takes the real-time line (%0d lines taken)", model_taken()));
    rq_hold[4] = 0;
    wq_hold[3] = 0;
    wait_idle("write hit on the real-time line below the limit");
    wchk_full = 0;
    wb_delay_max = 30;
  endtask

  // Directed: a write flagged real-time while twelve lines are taken
  task automatic directed_rt_write();
    int next_tag = 300;
    int first_tag;
    int second_tag;
    int wb_before;
    longint refused_at;
    $display("cycle %0d: directed ecc_rt_write", cycle);
    req_pct = 100;
    issue_pct = 100;
    rt_pct = 0;
    wr_rt_pct = 0;
    fill_err_pct = 0;
    wb_delay_max = 12;
    wchk_full = 1;

    // Take twelve lines, then fill two more with real-time reads
    make_taken(LINES - RT_LINES, next_tag);
    first_tag = next_tag++;
    second_tag = next_tag++;
    want_read(5, line_laddr(first_tag, 0), 1, 0);
    want_read(6, line_laddr(second_tag, 0), 1, 0);
    wait_idle("real-time reads of two new lines");
    check(model_taken() == LINES - RT_LINES, $sformatf(
          "the real-time reads leave twelve lines taken (%0d)", model_taken()));

    // Grant a real-time-flagged write hit at once, so that 13 lines are taken
    $display("cycle %0d: real-time-flagged write hit on a real-time read's line, twelve lines taken", cycle);
    wb_before = n_wb;
    want_write(4, line_laddr(first_tag, 2), 1);
    wq_rt[4] = 1;
    wait_answer(1, 4, 200, 0, "real-time-flagged write hit at twelve taken lines");
    check(wq_granted_at[4] >= 0 && wq_refusals[4] == 0, $sformatf(
          "real-time-flagged write hit at twelve taken lines granted at its first lookup (%0d refusals)",
          wq_refusals[4]));
    check(wq_line[4] == rq_line[5], $sformatf("the write hit line %0d of the real-time read (line %0d)",
                                             wq_line[4], rq_line[5]));
    check(model_taken() == LINES - RT_LINES + 1, $sformatf(
          "the real-time-flagged write takes a thirteenth line (%0d lines taken)", model_taken()));
    check(n_wb == wb_before, "no write-back started for the real-time-flagged write");

    // Grant a plain write hit on the line that the held write pins, which takes no further line
    want_write(5, line_laddr(first_tag, 4), 0);
    wait_answer(1, 5, 200, 0, "plain write hit on the line of the real-time-flagged write");
    check(wq_granted_at[5] >= 0 && wq_refusals[5] == 0, $sformatf(
          "plain write hit on a taken line granted at its first lookup with 13 lines taken (%0d refusals)",
          wq_refusals[5]));

    // Refuse a plain write hit on the other real-time read's line, then grant it after write-backs
    $display("cycle %0d: plain write hit on a real-time read's line, 13 lines taken", cycle);
    want_write(6, line_laddr(second_tag, 2), 0);
    wait_answer(1, 6, 200, 0, "plain write hit on a real-time read's line");
    check(wq_refusals[6] > 0 && wq_granted_at[6] < 0,
          "plain write hit on a real-time read's line refused with 13 lines taken");
    refused_at = cycle;
    wait_answer(1, 6, 3000, 1, "plain write hit on a real-time read's line");
    check(n_wb > wb_before && wb_wr_between(refused_at - 3, wq_granted_at[6]),
          "the plain write was granted after a write-back's WR");
    wq_hold[4] = 0;
    wait_idle("real-time-flagged write");
    wchk_full = 0;
    wb_delay_max = 30;
  endtask

  // Directed: with thirteen lines taken and no request, a free slot starts one write-back
  task automatic directed_over_limit();
    int next_tag = 400;
    int rt_tag;
    int wb_before;
    $display("cycle %0d: directed ecc_over_limit_writeback", cycle);
    req_pct = 100;
    issue_pct = 100;
    rt_pct = 0;
    wr_rt_pct = 0;
    fill_err_pct = 0;
    wb_delay_max = 12;
    wchk_full = 1;

    // Take twelve dirty lines, then a clean one that a real-time read leaves
    make_taken(LINES - RT_LINES, next_tag);
    rt_tag = next_tag++;
    want_read(7, line_laddr(rt_tag, 0), 1, 0);
    wait_idle("real-time read of a new line");

    // Take a thirteenth line with a held real-time-flagged write, and make no other request
    wb_before = n_wb;
    want_write(7, line_laddr(rt_tag, 2), 1);
    wq_rt[7] = 1;
    wait_answer(1, 7, 200, 1, "real-time-flagged write past the limit");
    check(wq_refusals[7] == 0, "real-time-flagged write past the limit granted at its first lookup");
    step(150);
    check(n_wb == wb_before + 1, $sformatf(
          "one write-back started with no refusal at thirteen taken lines (%0d started)", n_wb - wb_before));
    check(model_taken() == LINES - RT_LINES, $sformatf(
          "twelve lines taken after the write-back's WR (%0d)", model_taken()));

    // Let the write finish: its line stays taken and no further write-back starts
    wq_hold[7] = 0;
    wait_idle("real-time-flagged write past the limit");
    step(100);
    check(n_wb == wb_before + 1 && model_taken() == LINES - RT_LINES, $sformatf(
          "no write-back at twelve taken lines (%0d started, %0d taken)", n_wb - wb_before, model_taken()));
    wchk_full = 0;
    wb_delay_max = 30;
  endtask

  // Directed: a refused read raises the drain request until its grant
  task automatic directed_drain();
    int next_tag = 500;
    int limit = csr_ecc_drain_after == 0 ? 1 : int'(csr_ecc_drain_after);
    longint drain_at = -1;
    int refusals_at_drain = 0;
    int c = 0;
    $display("cycle %0d: directed ecc_drain_request, limit %0d", cycle, limit);
    req_pct = 100;
    issue_pct = 100;
    rt_pct = 0;
    wr_rt_pct = 0;
    fill_err_pct = 0;
    wb_delay_max = 12;
    wchk_full = 1;
    make_taken(LINES - RT_LINES, next_tag);
    check(!ecc_wb_drain, "no drain request with twelve idle dirty lines and no refusal");

    // Hold every write-back for at least 200 cycles before its WR
    wb_delay_min = 200;
    wb_delay_max = 260;
    want_read(8, line_laddr(next_tag++, 0), 0, 0);
    while (rq_granted_at[8] < 0 && c < 3000) begin
      if (ecc_wb_drain && drain_at < 0) begin
        drain_at = cycle;
        refusals_at_drain = rq_refusals[8];
      end
      step(1);
      c++;
    end
    check(rq_granted_at[8] >= 0, "refused read granted within 3000 cycles");
    check(drain_at >= 0 && drain_at < rq_granted_at[8], "drain request raised before the grant");
    check(refusals_at_drain >= limit, $sformatf("drain request after %0d refusals, limit %0d",
                                                refusals_at_drain, limit));
    c = 0;
    while (ecc_wb_drain && c < 400) begin
      step(1);
      c++;
    end
    check(!ecc_wb_drain, "drain request dropped after the grant");
    wb_delay_min = 2;
    wb_delay_max = 30;
    wait_idle("drain request");
    wchk_full = 0;
  endtask

  // Directed: write-back copy clears dirty bits; a write during the write-back keeps the line
  task automatic directed_redirty();
    $display("cycle %0d: directed ecc_writeback_redirty", cycle);
    wb_delay_max = 150;
    n_tags = 17;
    req_pct = 100;
    issue_pct = 100;
    rt_pct = 0;
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 17; k++) begin
        wq_state[k] = E_WANT;
        wq_laddr[k] = line_laddr(k, round);
        wq_rt[k] = 0;
      end
      for (int c = 0; c < 400; c++) begin
        if (c == 60 + round * 7)
          for (int k = 17; k < 20; k++) begin
            wq_state[k] = E_WANT;
            wq_laddr[k] = line_laddr(k - 17, round + 4);
            wq_rt[k] = 0;
          end
        @(ticked);
      end
      drain($sformatf("re-dirty round %0d", round));
    end
    check(n_redirty > 0 && n_wb_hit > 0, $sformatf(
          "writes hit lines during their write-back (%0d) and re-dirtied bytes (%0d)", n_wb_hit, n_redirty));
    wb_delay_max = 30;
  endtask

  //------------------------------------------------------------------
  // Main
  //------------------------------------------------------------------

  // Run one testbench cycle at every falling edge. The sequences wait on ticked, so that tick has one
  // caller and is built once.
  always @(negedge clk)
    if (ticking) begin
      tick();
      ->ticked;
    end

  // Cover a request refused while twelve lines are taken
  c_ecc_taken_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_rsp_valid && !ecc_rsp_ok && rsp_at_limit);

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk)
    if (cycle == max_cycles) begin
      check(0, $sformatf("watchdog: cycle budget of %0d spent", max_cycles));
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_ecc_cache failed");
    end

  always @(posedge clk)
    if (cycle % 20000 == 0 && cycle > 0)
      $display("cycle %0d: %0d RD, %0d WR, %0d write-backs, %0d checks failed", cycle, n_rd, n_wr, n_wb,
               failed);

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    trace = $test$plusargs("trace");

    void'($urandom(seed));
    $display("tb_ecc_cache: seed %0d", seed);
    csr_ecc_en = 1;
    csr_bl32 = 1;
    csr_ecc_flush = 0;
    txq_ecc_req_valid = 0;
    txq_ecc_req_wr = 0;
    txq_ecc_req_idx = 0;
    txq_ecc_req_laddr = 0;
    txq_ecc_req_rt = 0;
    txq_ecc_req_port = 0;
    bnk_col_issue_valid = 0;
    bnk_col_issue_wr = 0;
    bnk_col_issue_idx = 0;
    bnk_wr_issue_valid = 0;
    bnk_wr_issue_wbl = 0;
    col_wsrc = 0;
    dp_chk_pop = 0;
    dp_wchk_valid = 0;
    dp_wchk_beat = 0;
    dp_wchk_last = 0;
    dp_wchk_en = 0;
    dp_wchk_data = 0;
    dp_ecc_wb_rd_en = 0;
    dp_ecc_wb_rd_buf = 0;
    dp_ecc_wb_rd_beat = 0;
    dp_fill_valid = 0;
    dp_fill_line = 0;
    dp_fill_beat = 0;
    dp_fill_data = 0;
    dp_fill_err = 0;
    qos_ird_ready = 0;
    qos_iwr_ready = 0;
    csr_ecc_drain_after = 4'($urandom_range(6));
    drain_refusals = 0;
    drain_known = 1;
    drain_cond_hist = 0;
    drain_prev = 0;
    $display("tb_ecc_cache: drain after %0d refusals", csr_ecc_drain_after);
    for (int i = 0; i < LINES; i++) begin
      m_valid[i] = 0;
      m_pin[i] = 0;
      m_gpin[i] = 0;
      m_fill[i] = 0;
      m_wbp[i] = 0;
      m_rt_took[i] = 0;
    end
    m_vptr = 0;
    col_issue_wb = -1;
    last_col = -10;
    for (int k = 0; k < RQ_N; k++) rq_state[k] = E_FREE;
    for (int k = 0; k < WQ_N; k++) begin
      wq_state[k] = E_FREE;
      wq_rt[k] = 0;
    end
    wr_rt_pct = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (3) @(negedge clk);
    @(posedge clk);
    ticking = 1;

    // Directed cases first, then random traffic over few and many ECC lines
    directed_redirty();
    flush_and_audit("re-dirty");
    directed_taken_limit();
    flush_and_audit("taken limit, below the limit");
    directed_rt_write();
    flush_and_audit("real-time-flagged write");
    directed_over_limit();
    flush_and_audit("write-back past the limit");
    directed_drain();
    flush_and_audit("drain request");

    fill_err_pct = 0;
    n_tags = 8;
    req_pct = 60;
    wr_pct = 40;
    rt_pct = 20;
    issue_pct = 70;
    run_phase("hits on 8 lines", 3000, 6, 3);
    n_tags = 40;
    run_phase("misses and evictions on 40 lines", 6000, 8, 6);
    fill_err_pct = 10;
    rt_pct = 50;
    wr_rt_pct = 15;
    run_phase("fills with errors, half real-time", 4000, 10, 4);
    flush_and_audit("random traffic");
    n_tags = 24;
    issue_pct = 20;
    rt_pct = 10;
    wr_rt_pct = 0;
    run_phase("pins held long, reserve pressure", 5000, 20, 10);
    flush_and_audit("reserve pressure");

    // Write-heavy traffic that keeps twelve lines taken; every cycle checks the count
    begin
      int full_before = n_full_cycles;
      int refusals_before = n_reserve_refusal;
      int rt_before = n_rt_reserve_use;
      int rt_write_before;
      rt_write_before = n_rt_write_over;
      n_tags = 40;
      req_pct = 80;
      issue_pct = 40;
      rt_pct = 25;
      wr_rt_pct = 10;
      fill_err_pct = 0;
      run_phase("write-heavy traffic at the taken limit", 6000, 6, 12);
      check(n_full_cycles > full_before && n_reserve_refusal > refusals_before && n_rt_reserve_use > rt_before &&
            n_rt_write_over > rt_write_before,
            $sformatf("twelve lines taken for %0d cycles, %0d refusals at the limit, %0d real-time read and %0d real-time-flagged write grants at the limit",
                      n_full_cycles - full_before, n_reserve_refusal - refusals_before, n_rt_reserve_use - rt_before,
                      n_rt_write_over - rt_write_before));
      flush_and_audit("taken limit traffic");
    end

    // The same with 32-byte accesses
    restart(0);
    directed_redirty();
    n_tags = 40;
    issue_pct = 70;
    rt_pct = 30;
    wr_rt_pct = 10;
    fill_err_pct = 5;
    run_phase("BL16 misses and evictions", 5000, 8, 6);
    flush_and_audit("BL16 traffic");

    // Check that the run reached every case it is meant to cover
    check(n_wb_hit > 0 && n_redirty > 0, "hits and writes during write-backs covered");
    check(n_reserve_refusal > 0 && n_rt_reserve_use > 0 && n_taken_max >= LINES - RT_LINES, $sformatf(
          "refusals at twelve taken lines (%0d), real-time grants at the limit (%0d) and a maximum of %0d taken lines covered",
          n_reserve_refusal, n_rt_reserve_use, n_taken_max));
    check(n_rt_write > 0 && n_rt_write_over > 0, $sformatf(
          "real-time-flagged writes granted (%0d), %0d of them past twelve taken lines", n_rt_write, n_rt_write_over));
    $display("cycle %0d: %0d cycles at twelve taken lines, %0d refusals left open by the rule, %0d allocations on a line other than the model's guess, %0d real-time-flagged writes granted (%0d past twelve taken lines), at most %0d lines taken",
             cycle, n_full_cycles, n_open_refusal, n_alloc_moved, n_rt_write, n_rt_write_over, n_taken_max);
    check(n_fill_err > 0 && n_dirty_victim > 0 && n_refused > 0, "fill errors, dirty victims and refusals covered");
    check(n_drain_rise > 0 && n_free_slot_offer > 0, $sformatf(
          "drain requests (%0d, %0d cycles) and free-slot write-backs past twelve lines (%0d offers) covered",
          n_drain_rise, n_drain_cycles, n_free_slot_offer));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ecc_cache failed");
    $finish;
  end

endmodule
