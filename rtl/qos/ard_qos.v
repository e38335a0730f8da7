// Quality of service and insert arbiter

module ard_qos (
    input             clk,
    input             rst_n,
    input             seq_running,
    input             csr_ecc_en,
    input  [     7:0] axi_rd_valid,
    // Bits below 32 B are not part of a line address
    /* verilator lint_off UNUSEDSIGNAL */
    input  [8*33-1:0] axi_rd_addr,
    input  [8*33-1:0] axi_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [ 8*7-1:0] axi_rd_rbl,
    input  [     7:0] axi_wr_valid,
    input  [ 8*7-1:0] axi_wr_wbl,
    input  [8*64-1:0] axi_wr_mask,
    input  [     7:0] axi_rd_done,
    input  [     7:0] map_rd_rank,
    input  [ 8*4-1:0] map_rd_bank,
    input  [8*18-1:0] map_rd_row,
    input  [ 8*6-1:0] map_rd_col,
    input  [     7:0] map_wr_rank,
    input  [ 8*4-1:0] map_wr_bank,
    input  [8*18-1:0] map_wr_row,
    input  [ 8*6-1:0] map_wr_col,
    input  [ 8*2-1:0] csr_qos_class,
    input  [ 8*8-1:0] csr_qos_max_rd,
    input  [8*12-1:0] csr_qos_deadline,
    input  [8*16-1:0] csr_qos_rate,
    input  [ 8*8-1:0] csr_qos_depth,
    input  [    11:0] csr_age_limit,
    input             ecc_ird_valid,
    input  [     8:0] ecc_ird_tag,
    input  [     1:0] ecc_ird_class,
    input             ecc_ird_rsv,
    input  [    27:0] map_ird_laddr,
    input             map_ird_rank,
    input  [     3:0] map_ird_bank,
    input  [    17:0] map_ird_row,
    input  [     5:0] map_ird_col,
    input             ecc_iwr_valid,
    input  [     1:0] ecc_iwr_src,
    input  [     6:0] ecc_iwr_buf,
    input  [    63:0] ecc_iwr_mask,
    input  [     1:0] ecc_iwr_class,
    input             ecc_iwr_rsv,
    input  [    27:0] map_iwr_laddr,
    input             map_iwr_rank,
    input  [     3:0] map_iwr_bank,
    input  [    17:0] map_iwr_row,
    input  [     5:0] map_iwr_col,
    input             txq_rd_ins_ready,
    input             txq_wr_ins_ready,
    input             txq_wr_ins_held,
    input             txq_wr_ins_wait_valid,
    input  [     4:0] txq_wr_ins_wait_idx,
    input  [    31:0] txq_wq_ready,
    input             txq_rd_alloc_valid,
    input  [     5:0] txq_rd_alloc_idx,
    input  [     2:0] txq_rd_alloc_port,
    input             txq_rd_alloc_int,
    input  [    63:0] txq_rq_ecc_wait,
    input  [    63:0] txq_rq_fill_due,
    input             txq_wr_alloc_valid,
    input  [     4:0] txq_wr_alloc_idx,
    // Write entries have no deadline, so their owner is not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  [     2:0] txq_wr_alloc_port,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [     1:0] txq_rd_rel_cnt,
    input             txq_fwd_valid,
    input             bnk_col_issue_valid,
    input             bnk_col_issue_wr,
    input  [     5:0] bnk_col_issue_idx,
    input  [     1:0] txq_wr_rel_cnt,
    output [     7:0] qos_rd_ready,
    output [     7:0] qos_wr_ready,
    output            qos_ird_ready,
    output            qos_iwr_ready,
    output            qos_rd_ins_valid,
    output [     2:0] qos_rd_ins_port,
    output [     1:0] qos_rd_ins_kind,
    output [     1:0] qos_rd_ins_class,
    output [    27:0] qos_rd_ins_laddr,
    output            qos_rd_ins_rank,
    output [     3:0] qos_rd_ins_bank,
    output [    17:0] qos_rd_ins_row,
    output [     5:0] qos_rd_ins_col,
    output [     6:0] qos_rd_ins_rbl,
    output            qos_wr_ins_valid,
    output [     2:0] qos_wr_ins_port,
    output [     1:0] qos_wr_ins_src,
    output            qos_wr_ins_rmw,
    output [     1:0] qos_wr_ins_class,
    output [    27:0] qos_wr_ins_laddr,
    output            qos_wr_ins_rank,
    output [     3:0] qos_wr_ins_bank,
    output [    17:0] qos_wr_ins_row,
    output [     5:0] qos_wr_ins_col,
    output [     6:0] qos_wr_ins_wbl,
    output [    63:0] qos_wr_ins_mask,
    output [64*8-1:0] qos_rq_age,
    output [    63:0] qos_rq_due,
    output [    63:0] qos_rq_late,
    output [    63:0] qos_rq_aged,
    output [32*8-1:0] qos_wq_age,
    output [    31:0] qos_wq_aged,
    output            qos_wr_hold_busy,
    output            qos_wr_ins_line_held,
    output            qos_init_held,
    output            qos_wr_drain
);

  // Only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RD_DATA_W = ARD_TAG_KIND_W + ARD_CLASS_W + ARD_LADDR_W + ARD_RANK_W + ARD_BANK_W + ARD_ROW_W + ARD_COL_W + ARD_RBL_W;
  localparam WR_DATA_W = ARD_WSRC_W + 1 + ARD_CLASS_W + ARD_LADDR_W + ARD_RANK_W + ARD_BANK_W + ARD_ROW_W + ARD_COL_W + ARD_WBL_W + ARD_MASK_W;
  localparam RQ_FREE_W = ARD_RQ_W + 1;
  localparam WQ_FREE_W = ARD_WQ_W + 1;
  localparam OUT_W = 8;
  localparam WORDS = ARD_MASK_W / 8;
  localparam INS_W = WR_DATA_W + 1;

  reg     [          RQ_FREE_W-1:0] rq_free_q;
  reg     [          WQ_FREE_W-1:0] wq_free_q;
  wire                              rq_free_any;
  wire                              rq_free_int;
  wire                              rq_free_rt;
  wire                              rq_free_rmw;
  wire                              rq_free_shared;
  wire                              rq_free_fill;
  reg     [          RQ_FREE_W-1:0] rq_fill_held_q;
  reg     [          RQ_FREE_W-1:0] rq_rt_held_q;
  reg     [          RQ_FREE_W-1:0] rq_fill_held_d;
  reg     [          RQ_FREE_W-1:0] rq_rt_held_d;
  wire    [          RQ_FREE_W-1:0] rq_fill_base;
  wire    [          RQ_FREE_W-1:0] rq_rt_base;
  wire                              fill_grant;
  wire    [                    3:0] outcome_sel;
  wire    [                    2:0] taken_sel;
  wire    [          RQ_FREE_W-1:0] rq_free_base;
  wire    [                 5*12-1:0] outcome_over;
  wire    [                    3:0] outcome_full;
  wire    [                  2*3-1:0] taken_over;
  reg     [                    4:0] rq_over_d;
  reg     [                    1:0] rq_free_d;
  reg                               rq_rt_full_d;
  reg     [                    4:0] rq_over_q;
  reg     [                    1:0] rq_free_flag_q;
  reg                               rq_rt_full_q;
  reg     [           ARD_RQ_N-1:0] rq_rt_q;
  reg     [           ARD_RQ_N-1:0] rq_fill_q;
  reg                               take_rt_q;
  reg                               take_fill_q;
  reg                               fwd_rt_q;
  reg                               issue_rd_q;
  reg                               issue_fill_q;
  reg                               issue_rt_q;
  wire                              fwd_rel;
  wire                              rd_grant_rt;
  reg                               rmw_wait_q;
  reg     [          ARD_NPORT-1:0] rt_ports;
  wire                              wq_free_any;
  wire                              wq_free_int;
  wire                              wq_free_port;
  wire                              int_rd_grant;
  wire                              ird_first;
  wire                              int_wr_grant;
  wire    [          ARD_NPORT-1:0] ins_rd_grant;
  wire    [          ARD_NPORT-1:0] ins_wr_grant;
  reg     [          ARD_NPORT-1:0] wr_rmw;
  wire                              rmw_grant;
  reg     [           ARD_RQ_N-1:0] rq_int_q;
  wire    [           ARD_RQ_N-1:0] rq_due_port;
  wire                              rd_load;
  wire                              wr_load;
  wire                              rd_urgent_load;
  wire                              wr_urgent_load;
  wire                              rd_ins_urgent;
  wire                              wr_ins_urgent;
  wire                              rd_park;
  wire                              wr_park;
  wire    [          ARD_NPORT-1:0] bucket_ok;
  wire    [          ARD_NPORT-1:0] rd_limit_ok;
  reg     [          ARD_NPORT-1:0] rd_offer;
  reg     [          ARD_NPORT-1:0] wr_offer;
  wire    [          ARD_NPORT-1:0] rd_wait;
  wire    [          ARD_NPORT-1:0] wr_wait;
  wire    [          ARD_NPORT-1:0] rd_grant;
  wire    [          ARD_NPORT-1:0] wr_grant;
  reg     [ARD_NPORT*RD_DATA_W-1:0] rd_data_in;
  reg     [    ARD_NPORT*INS_W-1:0] wr_data_in;
  wire    [              INS_W-1:0] wr_ins_word;
  wire                              ins_returned;
  wire    [          RD_DATA_W-1:0] rd_ins_data;
  wire    [          WR_DATA_W-1:0] wr_ins_data;
  wire    [        ARD_RQ_N*12-1:0] rq_age_next;
  wire    [           ARD_WQ_N-1:0] wq_age_aged;
  wire                              wr_held_q;
  wire                              wr_retry_grant;
  wire    [          ARD_NPORT-1:0] hold_valid_q;
  wire    [ARD_NPORT*WR_DATA_W-1:0] hold_data_q;
  wire    [          ARD_NPORT-1:0] hold_port_busy;
  wire    [          WR_DATA_W-1:0] ihold_data_q;
  wire                              ihold_ready;
  wire                              ihold_busy;
  wire                              ihold_grant;
  wire                              iwr_urgent_grant;
  wire                              iwr_new_grant;
  wire                              iwr_block;
  wire    [          ARD_NPORT-1:0] retry_first;
  wire                              retry_any;
  wire    [           ARD_WQ_N-1:0] hold_aged_q;
  // Write entries carry no deadline, so their next age is not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [        ARD_WQ_N*12-1:0] wq_age_next;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                           port;
  integer                           word;
  integer                           outcome;
  integer                           taken;
  genvar gport;
  genvar goutcome;
  genvar gtaken;

  // Count free queue entries
  // An entry is taken at the grant, so the request waiting in the insert
  // register is already counted.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_free_q <= ARD_RQ_N[RQ_FREE_W-1:0];
      wq_free_q <= ARD_WQ_N[WQ_FREE_W-1:0];
    end else begin
      rq_free_q <= rq_free_q - {{(RQ_FREE_W - 1) {1'b0}}, |ins_rd_grant} - {{(RQ_FREE_W - 1) {1'b0}}, rmw_grant} +
                   {{(RQ_FREE_W - 2) {1'b0}}, txq_rd_rel_cnt};
      wq_free_q <= wq_free_q - {{(WQ_FREE_W - 1) {1'b0}}, (|ins_wr_grant) && !wr_retry_grant && !ihold_grant} +
                   {{(WQ_FREE_W - 2) {1'b0}}, txq_wr_rel_cnt};
    end
  end

  // Track the class of every read entry
  // The class is taken from the insert register at the take, because the port's class register may
  // change while the request waits there. An ECC fill is the one read that enters through an urgent
  // grant.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_rt_q   <= 1'b0;
      take_fill_q <= 1'b0;
      fwd_rt_q    <= 1'b0;
      rq_rt_q     <= {ARD_RQ_N{1'b0}};
      rq_fill_q   <= {ARD_RQ_N{1'b0}};
    end else begin
      take_rt_q <= qos_rd_ins_valid && txq_rd_ins_ready && (qos_rd_ins_kind == ARD_TAG_PORT) &&
                   (qos_rd_ins_class == ARD_CLASS_RT);
      take_fill_q <= qos_rd_ins_valid && txq_rd_ins_ready && rd_ins_urgent;
      if (txq_fwd_valid) begin
        fwd_rt_q <= take_rt_q;
      end
      if (txq_rd_alloc_valid) begin
        rq_rt_q[txq_rd_alloc_idx]   <= take_rt_q && !txq_rd_alloc_int;
        rq_fill_q[txq_rd_alloc_idx] <= take_fill_q;
      end
    end
  end

  // Register the class of each release
  // The queue reports a release one cycle after the column issue, so the issue is registered here to
  // line up with it. Whatever the count holds beyond the issue is the end of a forward.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_rd_q   <= 1'b0;
      issue_fill_q <= 1'b0;
      issue_rt_q   <= 1'b0;
    end else begin
      issue_rd_q   <= bnk_col_issue_valid && !bnk_col_issue_wr;
      issue_fill_q <= bnk_col_issue_valid && !bnk_col_issue_wr && rq_fill_q[bnk_col_issue_idx];
      issue_rt_q   <= bnk_col_issue_valid && !bnk_col_issue_wr && rq_rt_q[bnk_col_issue_idx];
    end
  end

  assign fwd_rel     = txq_rd_rel_cnt[1] || (txq_rd_rel_cnt[0] && !issue_rd_q);
  assign rd_grant_rt = |(rd_grant & rt_ports);

  // Count the entries held by ECC fills and real-time reads
  assign rq_fill_base = rq_fill_held_q - {{(RQ_FREE_W - 1) {1'b0}}, issue_fill_q};
  assign rq_rt_base = rq_rt_held_q - {{(RQ_FREE_W - 1) {1'b0}}, issue_rt_q} -
                      {{(RQ_FREE_W - 1) {1'b0}}, fwd_rel && fwd_rt_q};
  assign fill_grant = int_rd_grant && ecc_ird_rsv;

  // Work out what each reserve still lacks, for every outcome of this cycle's grants
  // The grants come late, so the reserves are formed for each outcome and compared there with each
  // free count the grants can leave. One set of flags is picked with plain gates just ahead of the
  // registers, and the offers then read a register only. A fill past the sixteenth would be a cache
  // fault, and it then leaves the real-time reserve too.
  assign rq_free_base = rq_free_q + {{(RQ_FREE_W - 2) {1'b0}}, txq_rd_rel_cnt};

  generate
    for (goutcome = 0; goutcome < 4; goutcome = goutcome + 1) begin : g_outcome
      localparam [1:0] OUTCOME = goutcome;
      wire [RQ_FREE_W-1:0] fill_held;
      wire [RQ_FREE_W-1:0] rt_held;
      wire [RQ_FREE_W-1:0] fill_short;
      wire [RQ_FREE_W-1:0] rt_short;
      wire [RQ_FREE_W-1:0] fill_keep;
      wire [RQ_FREE_W-1:0] shared_keep;
      wire [RQ_FREE_W-1:0] shared_plus;

      assign fill_held = rq_fill_base + {{(RQ_FREE_W - 1) {1'b0}}, OUTCOME[0]};
      assign rt_held = rq_rt_base + {{(RQ_FREE_W - 1) {1'b0}}, OUTCOME[1]};
      assign fill_short = (fill_held < ARD_RQ_FILL_RSV[RQ_FREE_W-1:0]) ?
                          (ARD_RQ_FILL_RSV[RQ_FREE_W-1:0] - fill_held) : {RQ_FREE_W{1'b0}};
      assign rt_short = (rt_held < ARD_RQ_RT_RSV[RQ_FREE_W-1:0]) ? (ARD_RQ_RT_RSV[RQ_FREE_W-1:0] - rt_held) :
                        {RQ_FREE_W{1'b0}};
      assign fill_keep = (fill_short == {RQ_FREE_W{1'b0}}) ? rt_short : {RQ_FREE_W{1'b0}};
      assign shared_keep = fill_short + rt_short;
      assign shared_plus = fill_short + rt_short + {{(RQ_FREE_W - 1) {1'b0}}, 1'b1};
      assign outcome_sel[goutcome] = ({rd_grant_rt, fill_grant} == OUTCOME);
      assign outcome_full[goutcome] = (rt_short == {RQ_FREE_W{1'b0}});

      for (gtaken = 0; gtaken < 3; gtaken = gtaken + 1) begin : g_taken
        localparam [RQ_FREE_W-1:0] TAKEN = gtaken;
        wire [RQ_FREE_W-1:0] free_left = rq_free_base - TAKEN;

        assign outcome_over[(goutcome*3+gtaken)*5+:5] = {
          free_left > rt_short,
          free_left > shared_plus,
          free_left > shared_keep,
          free_left > fill_short,
          free_left > fill_keep
        };
      end
    end

    // Compare the free counts with the fixed limits used with ECC off
    for (gtaken = 0; gtaken < 3; gtaken = gtaken + 1) begin : g_taken_fixed
      localparam [RQ_FREE_W-1:0] TAKEN = gtaken;
      wire [RQ_FREE_W-1:0] free_left = rq_free_base - TAKEN;

      assign taken_over[gtaken*2+:2] = {
        free_left > {{(RQ_FREE_W - 1) {1'b0}}, 1'b1},
        free_left != {RQ_FREE_W{1'b0}}
      };
    end
  endgenerate

  // Decode the entries taken this cycle into one-hot selects
  assign taken_sel[0] = !(|ins_rd_grant) && !rmw_grant;
  assign taken_sel[1] = (|ins_rd_grant) != rmw_grant;
  assign taken_sel[2] = (|ins_rd_grant) && rmw_grant;

  always @(*) begin
    rq_fill_held_d = rq_fill_base + {{(RQ_FREE_W - 1) {1'b0}}, fill_grant};
    rq_rt_held_d   = rq_rt_base + {{(RQ_FREE_W - 1) {1'b0}}, rd_grant_rt};
    rq_over_d      = 5'd0;
    rq_free_d      = 2'd0;
    rq_rt_full_d   = 1'b0;
    for (outcome = 0; outcome < 4; outcome = outcome + 1) begin
      rq_rt_full_d = rq_rt_full_d | (outcome_sel[outcome] && outcome_full[outcome]);
    end
    for (taken = 0; taken < 3; taken = taken + 1) begin
      for (outcome = 0; outcome < 4; outcome = outcome + 1) begin
        rq_over_d = rq_over_d |
            ({5{outcome_sel[outcome] && taken_sel[taken]}} & outcome_over[(outcome*3+taken)*5+:5]);
      end
      rq_free_d = rq_free_d | ({2{taken_sel[taken]}} & taken_over[taken*2+:2]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_fill_held_q <= {RQ_FREE_W{1'b0}};
      rq_rt_held_q   <= {RQ_FREE_W{1'b0}};
      rq_over_q      <= {
        (ARD_RQ_N > ARD_RQ_RT_RSV),
        (ARD_RQ_N > ARD_RQ_FILL_RSV + ARD_RQ_RT_RSV + 1),
        (ARD_RQ_N > ARD_RQ_FILL_RSV + ARD_RQ_RT_RSV),
        (ARD_RQ_N > ARD_RQ_FILL_RSV),
        (ARD_RQ_N > 0)
      };
      rq_free_flag_q <= {(ARD_RQ_N > 1), (ARD_RQ_N != 0)};
      rq_rt_full_q   <= 1'b0;
      rmw_wait_q     <= 1'b0;
    end else begin
      rq_fill_held_q <= rq_fill_held_d;
      rq_rt_held_q   <= rq_rt_held_d;
      rq_over_q      <= rq_over_d;
      rq_free_flag_q <= rq_free_d;
      rq_rt_full_q   <= rq_rt_full_d;
      rmw_wait_q     <= |(axi_wr_valid & wr_rmw);
    end
  end

  // Keep entries back for ECC fills and real-time reads
  // A real-time port read leaves what the fill reserve still lacks (nothing with ECC off), and every
  // other read leaves that plus what the real-time reserve lacks. An RMW fill may be granted with a
  // read in the same cycle, so it leaves one entry more, and port reads leave that entry to a waiting
  // sub-word write so it is not starved. Real-time reads beyond their reserve wait with the other
  // reads, so that a real-time stream cannot take every entry that frees.
  assign rq_free_any    = rq_free_flag_q[0];
  assign rq_free_fill   = csr_ecc_en ? rq_over_q[0] : rq_free_any;
  assign rq_free_int    = csr_ecc_en ? rq_over_q[2] : rq_free_flag_q[1];
  assign rq_free_rmw    = rq_over_q[3];
  assign rq_free_shared = csr_ecc_en ? (rmw_wait_q ? rq_over_q[3] : rq_over_q[2]) : rq_over_q[4];
  assign rq_free_rt     = rq_rt_full_q ? rq_free_shared : csr_ecc_en ? rq_over_q[1] : rq_free_any;
  assign wq_free_any    = (wq_free_q != {WQ_FREE_W{1'b0}});
  assign wq_free_int    = (wq_free_q > {{(WQ_FREE_W - 1) {1'b0}}, 1'b1});
  assign wq_free_port   = csr_ecc_en ? (wq_free_q > ARD_WQ_INT_RSV[WQ_FREE_W-1:0]) : wq_free_any;

  // Count outstanding reads per port
  // The limit check is registered for both grant outcomes to keep the
  // compare off the arbiter path.
  generate
    for (gport = 0; gport < ARD_NPORT; gport = gport + 1) begin : g_out
      reg  [OUT_W-1:0] count_q;
      reg              limit_ok_q;
      wire [OUT_W-1:0] count_kept;
      wire [OUT_W-1:0] count_added;
      wire [OUT_W-1:0] count_max;

      assign count_kept  = count_q - {{(OUT_W - 1) {1'b0}}, axi_rd_done[gport]};
      assign count_added = count_kept + {{(OUT_W - 1) {1'b0}}, 1'b1};
      assign count_max   = csr_qos_max_rd[gport*OUT_W+:OUT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q    <= {OUT_W{1'b0}};
          limit_ok_q <= 1'b1;
        end else if (rd_grant[gport]) begin
          count_q    <= count_added;
          limit_ok_q <= (count_max == {OUT_W{1'b0}}) || (count_added < count_max);
        end else begin
          count_q    <= count_kept;
          limit_ok_q <= (count_max == {OUT_W{1'b0}}) || (count_kept < count_max);
        end
      end

      assign rd_limit_ok[gport] = limit_ok_q;
    end
  endgenerate

  // Regulate every port
  generate
    for (gport = 0; gport < ARD_NPORT; gport = gport + 1) begin : g_bucket
      ard_qos_bucket u_bucket (
          .clk          (clk),
          .rst_n        (rst_n),
          .csr_rate     (csr_qos_rate[gport*16+:16]),
          .csr_depth    (csr_qos_depth[gport*8+:8]),
          .bucket_charge({1'b0, rd_grant[gport]} + {1'b0, wr_grant[gport] && !hold_valid_q[gport]}),
          .bucket_ok    (bucket_ok[gport])
      );
    end
  endgenerate

  // Offer eligible ports. The arbiters take the late insert-register load last.
  assign rd_load = (!qos_rd_ins_valid || txq_rd_ins_ready) && !rd_park;
  assign wr_load = (!qos_wr_ins_valid || txq_wr_ins_ready || wr_held_q) && !wr_park;

  // Let ECC fills and write-backs pass a held request
  // A port write held by the same-line rule may wait for a write whose ECC line needs a write-back,
  // so a reserved request parks the held one instead of waiting behind it.
  assign rd_urgent_load = !qos_rd_ins_valid || txq_rd_ins_ready || (!rd_park && !rd_ins_urgent);
  assign wr_urgent_load = !qos_wr_ins_valid || txq_wr_ins_ready || wr_held_q || (!wr_park && !wr_ins_urgent);

  // Grant internal requests ahead of every port
  assign int_rd_grant = ecc_ird_valid && (ecc_ird_rsv ? (rd_urgent_load && rq_free_fill) : (rd_load && rq_free_int));
  // Return the internal hold ahead of new scrub and init writes, which wait while it is taken or
  // being loaded. Its entry was counted at its first grant, and the ECC unit is not answered again.
  assign iwr_urgent_grant = ecc_iwr_valid && ecc_iwr_rsv && wr_urgent_load && wq_free_any;
  assign ihold_grant = !(ecc_iwr_valid && ecc_iwr_rsv) && ihold_ready && wr_load;
  assign iwr_new_grant = ecc_iwr_valid && !ecc_iwr_rsv && !ihold_busy && wr_load && wq_free_int;
  assign int_wr_grant = iwr_urgent_grant || ihold_grant || iwr_new_grant;
  assign iwr_block = (ecc_iwr_valid && (ecc_iwr_rsv || !ihold_busy)) || ihold_ready;

  // Hold port reads while an internal read waits
  // With ECC on a scrub read short of entries lets real-time reads pass, because they may use the
  // entries it must leave. Every other port read needs at least as many free entries as the scrub read.
  assign ird_first = ecc_ird_valid && (!csr_ecc_en || ecc_ird_rsv || rq_free_int);

  // Flag port writes that cover part of a 64-bit word
  always @(*) begin
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      wr_rmw[port] = 1'b0;
      for (word = 0; word < WORDS; word = word + 1) begin
        if (|axi_wr_mask[port*ARD_MASK_W+word*8+:8] && !(&axi_wr_mask[port*ARD_MASK_W+word*8+:8])) begin
          wr_rmw[port] = csr_ecc_en;
        end
      end
    end
  end

  always @(*) begin
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      rt_ports[port] = (csr_qos_class[port*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_RT);
    end
  end

  always @(*) begin
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      rd_offer[port] = seq_running && !ird_first && axi_rd_valid[port] && bucket_ok[port] &&
                       rd_limit_ok[port] &&
                       (rt_ports[port] ? rq_free_rt : rq_free_shared);
      wr_offer[port] = !iwr_block && (retry_any ? retry_first[port] :
                       (seq_running && axi_wr_valid[port] && bucket_ok[port] && !hold_valid_q[port] &&
                        !hold_port_busy[port] && wq_free_port && (!wr_rmw[port] || rq_free_rmw)));
    end
  end

  // Count the wait of every request presented to the arbiters, offered or not
  // A port's next write does not wait while its held write is ahead of it. Aged read turns are given
  // only while the shared part of the read queue has an entry.
  assign rd_wait = {ARD_NPORT{seq_running}} & axi_rd_valid;
  assign wr_wait = {ARD_NPORT{seq_running}} & axi_wr_valid & ~hold_valid_q & ~hold_port_busy;

  ard_qos_arb u_rd_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (rd_offer),
      .arb_wait     (rd_wait),
      .arb_age_ok   (rq_free_shared),
      .arb_take     (rd_load),
      .csr_qos_class(csr_qos_class),
      .csr_age_limit(csr_age_limit),
      .arb_grant    (rd_grant)
  );

  ard_qos_arb u_wr_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (wr_offer),
      .arb_wait     (wr_wait),
      .arb_age_ok   (1'b1),
      .arb_take     (wr_load),
      .csr_qos_class(csr_qos_class),
      .csr_age_limit(csr_age_limit),
      .arb_grant    (wr_grant)
  );

  assign qos_rd_ready = rd_grant;
  assign qos_wr_ready = wr_grant & ~hold_valid_q;
  assign qos_ird_ready = int_rd_grant;
  assign qos_iwr_ready = iwr_urgent_grant || iwr_new_grant;
  assign rmw_grant = |(wr_grant & wr_rmw & ~hold_valid_q);

  // Load an internal request through the port 0 slot of the insert register
  assign ins_rd_grant = int_rd_grant ? {{(ARD_NPORT - 1) {1'b0}}, 1'b1} : rd_grant;
  assign ins_wr_grant = int_wr_grant ? {{(ARD_NPORT - 1) {1'b0}}, 1'b1} : wr_grant;

  // Gather each port's request fields
  always @(*) begin
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      rd_data_in[port*RD_DATA_W+:RD_DATA_W] = {
        ARD_TAG_PORT,
        csr_qos_class[port*ARD_CLASS_W+:ARD_CLASS_W],
        axi_rd_addr[port*ARD_ADDR_W+ARD_LADDR_LSB+:ARD_LADDR_W],
        map_rd_rank[port],
        map_rd_bank[port*ARD_BANK_W+:ARD_BANK_W],
        map_rd_row[port*ARD_ROW_W+:ARD_ROW_W],
        map_rd_col[port*ARD_COL_W+:ARD_COL_W],
        axi_rd_rbl[port*ARD_RBL_W+:ARD_RBL_W]
      };
      wr_data_in[port*INS_W+:INS_W] = {
        1'b0,
        ARD_WSRC_PORT,
        wr_rmw[port],
        csr_qos_class[port*ARD_CLASS_W+:ARD_CLASS_W],
        axi_wr_addr[port*ARD_ADDR_W+ARD_LADDR_LSB+:ARD_LADDR_W],
        map_wr_rank[port],
        map_wr_bank[port*ARD_BANK_W+:ARD_BANK_W],
        map_wr_row[port*ARD_ROW_W+:ARD_ROW_W],
        map_wr_col[port*ARD_COL_W+:ARD_COL_W],
        axi_wr_wbl[port*ARD_WBL_W+:ARD_WBL_W],
        axi_wr_mask[port*ARD_MASK_W+:ARD_MASK_W]
      };
      if (hold_valid_q[port]) begin
        wr_data_in[port*INS_W+:INS_W] = {1'b1, hold_data_q[port*WR_DATA_W+:WR_DATA_W]};
      end
    end
    if (int_rd_grant) begin
      rd_data_in[0+:RD_DATA_W] = {
        ecc_ird_tag[ARD_TAG_W-1-:ARD_TAG_KIND_W],
        ecc_ird_class,
        map_ird_laddr,
        map_ird_rank,
        map_ird_bank,
        map_ird_row,
        map_ird_col,
        ecc_ird_tag[ARD_RBL_W-1:0]
      };
    end
    if (ihold_grant) begin
      wr_data_in[0+:INS_W] = {1'b1, ihold_data_q};
    end else if (int_wr_grant) begin
      wr_data_in[0+:INS_W] = {
        1'b0,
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
    end
  end

  // Register the winners
  ard_qos_ins #(
      .DATA_W(RD_DATA_W)
  ) u_rd_ins (
      .clk         (clk),
      .rst_n       (rst_n),
      .ins_grant   (ins_rd_grant),
      .ins_urgent  (int_rd_grant && ecc_ird_rsv),
      .ins_data_in (rd_data_in),
      .ins_ready   (txq_rd_ins_ready),
      .ins_drop    (1'b0),
      .ins_valid   (qos_rd_ins_valid),
      .ins_port    (qos_rd_ins_port),
      .ins_data    (rd_ins_data),
      .ins_urgent_q(rd_ins_urgent),
      .park_valid  (rd_park)
  );

  ard_qos_ins #(
      .DATA_W(INS_W)
  ) u_wr_ins (
      .clk         (clk),
      .rst_n       (rst_n),
      .ins_grant   (ins_wr_grant),
      .ins_urgent  (iwr_urgent_grant),
      .ins_data_in (wr_data_in),
      .ins_ready   (txq_wr_ins_ready),
      .ins_drop    (wr_held_q),
      .ins_valid   (qos_wr_ins_valid),
      .ins_port    (qos_wr_ins_port),
      .ins_data    (wr_ins_word),
      .ins_urgent_q(wr_ins_urgent),
      .park_valid  (wr_park)
  );

  assign {qos_rd_ins_kind, qos_rd_ins_class, qos_rd_ins_laddr, qos_rd_ins_rank, qos_rd_ins_bank, qos_rd_ins_row,
          qos_rd_ins_col, qos_rd_ins_rbl} = rd_ins_data;
  assign {qos_wr_ins_src, qos_wr_ins_rmw, qos_wr_ins_class, qos_wr_ins_laddr, qos_wr_ins_rank, qos_wr_ins_bank, qos_wr_ins_row,
          qos_wr_ins_col, qos_wr_ins_wbl, qos_wr_ins_mask} = wr_ins_data;
  assign {ins_returned, wr_ins_data} = wr_ins_word;

  // Age the queue entries
  ard_qos_age #(
      .ENTRIES(ARD_RQ_N),
      .IDX_W  (ARD_RQ_W)
  ) u_rq_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (txq_rd_alloc_valid),
      .alloc_idx    (txq_rd_alloc_idx),
      .csr_age_limit(csr_age_limit),
      .age_view     (qos_rq_age),
      .age_aged     (qos_rq_aged),
      .age_next     (rq_age_next)
  );

  ard_qos_due #(
      .ENTRIES(ARD_RQ_N),
      .IDX_W  (ARD_RQ_W)
  ) u_rq_due (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (txq_rd_alloc_valid),
      .alloc_idx       (txq_rd_alloc_idx),
      .alloc_port      (txq_rd_alloc_port),
      .age_next        (rq_age_next),
      .csr_qos_class   (csr_qos_class),
      .csr_qos_deadline(csr_qos_deadline),
      .age_due         (rq_due_port)
  );

  // Keep deadlines off internal entries, which ride the port 0 slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_int_q <= {ARD_RQ_N{1'b0}};
    end else if (txq_rd_alloc_valid) begin
      rq_int_q[txq_rd_alloc_idx] <= txq_rd_alloc_int;
    end
  end

  // A port read that waits for its check bytes is not due yet, so it cannot hold its bank against the
  // fill it needs. The queue makes the fill of its line due instead, and the write-back that fill waits
  // on then counts as a due read's blocker. The queue also flags the RMW fill of a write that a late
  // read waits for, once that fill has its check bytes.
  assign qos_rq_late = rq_due_port & ~rq_int_q;
  assign qos_rq_due  = (qos_rq_late & ~txq_rq_ecc_wait) | txq_rq_fill_due;

  ard_qos_age #(
      .ENTRIES(ARD_WQ_N),
      .IDX_W  (ARD_WQ_W)
  ) u_wq_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (txq_wr_alloc_valid),
      .alloc_idx    (txq_wr_alloc_idx),
      .csr_age_limit(csr_age_limit),
      .age_view     (qos_wq_age),
      .age_aged     (wq_age_aged),
      .age_next     (wq_age_next)
  );

  // Hold writes that the queue holds for their line
  ard_qos_hold #(
      .WR_DATA_W(WR_DATA_W)
  ) u_hold (
      .clk                  (clk),
      .rst_n                (rst_n),
      .txq_wr_ins_ready     (txq_wr_ins_ready),
      .txq_wr_ins_held      (txq_wr_ins_held),
      .txq_wr_ins_wait_valid(txq_wr_ins_wait_valid),
      .txq_wr_ins_wait_idx  (txq_wr_ins_wait_idx),
      .txq_wq_ready         (txq_wq_ready),
      .wr_issue             (bnk_col_issue_valid && bnk_col_issue_wr),
      .wr_issue_idx         (bnk_col_issue_idx[ARD_WQ_W-1:0]),
      .qos_wr_ins_valid     (qos_wr_ins_valid),
      .qos_wr_ins_port      (qos_wr_ins_port),
      .qos_wr_ins_src       (qos_wr_ins_src),
      .qos_wr_ins_laddr     (qos_wr_ins_laddr),
      .wr_ins_data          (wr_ins_data),
      .ins_returned         (ins_returned),
      .wr_grant             (wr_grant),
      .int_wr_grant         (int_wr_grant),
      .ins_wr_grant_any     (|ins_wr_grant),
      .ihold_grant          (ihold_grant),
      .wr_park              (wr_park),
      .wr_held_q            (wr_held_q),
      .hold_valid_q         (hold_valid_q),
      .hold_data_q          (hold_data_q),
      .hold_port_busy       (hold_port_busy),
      .retry_first          (retry_first),
      .retry_any            (retry_any),
      .ihold_ready          (ihold_ready),
      .ihold_busy           (ihold_busy),
      .ihold_data_q         (ihold_data_q),
      .hold_aged_q          (hold_aged_q),
      .qos_wr_drain         (qos_wr_drain),
      .qos_wr_ins_line_held (qos_wr_ins_line_held),
      .qos_wr_hold_busy     (qos_wr_hold_busy),
      .qos_init_held        (qos_init_held)
  );

  assign wr_retry_grant = |(wr_grant & hold_valid_q);
  assign qos_wq_aged = wq_age_aged | hold_aged_q;

endmodule
