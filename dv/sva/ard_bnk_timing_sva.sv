// Command timing checker

module ard_bnk_timing_sva #(
    parameter int NRANK = 2,
    parameter int NBANK = 16,
    parameter int W = 12,
    parameter int ROW_W = 18
) (
    input             clk,
    input             rst_n,
    input [32*16-1:0] csr_tim_act,
    input [      1:0] csr_bank_org,
    input             csr_bl32,
    input [      1:0] bnk_slot_valid,
    input [  2*4-1:0] bnk_slot_code,
    input [      1:0] bnk_slot_rank,
    input [  2*4-1:0] bnk_slot_bank,
    input [ 2*18-1:0] bnk_slot_row,
    input [      1:0] bnk_slot_ap,
    input             seq_cmd_valid,
    input [      3:0] seq_cmd_code,
    input             seq_cmd_rank
);

  localparam int NRB = NRANK * NBANK;
  localparam int S = 20;
  localparam [W-1:0] NEVER = {W{1'b1}};

  localparam [3:0] C_ACT = 4'd1, C_RD = 4'd2, C_WR = 4'd3, C_MWR = 4'd4, C_PRE = 4'd5;
  localparam [3:0] C_PREA = 4'd6, C_REFAB = 4'd7, C_REFPB = 4'd8, C_MRW = 4'd9, C_MRR = 4'd10;
  localparam [3:0] C_SRE = 4'd11, C_SRX = 4'd12, C_PDE = 4'd13, C_PDX = 4'd14;

  // Timing fields, widened for sums
  function automatic [S-1:0] t(input integer f);
    t = {{(S - 16) {1'b0}}, csr_tim_act[f*16+:16]};
  endfunction

  function automatic [S-1:0] maxs(input [S-1:0] a, input [S-1:0] b);
    maxs = (a > b) ? a : b;
  endfunction

  function automatic [W-1:0] inc(input [W-1:0] v);
    inc = (v == NEVER) ? NEVER : v + 1'b1;
  endfunction

  wire [S-1:0] burst = csr_bl32 ? 20'd4 : 20'd2;
  wire [S-1:0] g_rcd = t(0);
  wire [S-1:0] g_rppb = t(1);
  wire [S-1:0] g_rpab = t(2);
  wire [S-1:0] g_ras = t(3);
  wire [S-1:0] g_rc = t(4);
  wire [S-1:0] g_rrdl = t(5);
  wire [S-1:0] g_rrds = t(6);
  wire [S-1:0] g_faw = t(7);
  wire [S-1:0] g_ccdl = maxs(burst, t(8));
  wire [S-1:0] g_ccds = maxs(burst, t(9));
  wire [S-1:0] g_wtrl = t(29) + burst + t(10);
  wire [S-1:0] g_wtrs = t(29) + burst + t(11);
  wire [S-1:0] g_rtw = t(12);
  wire [S-1:0] g_wrpre = t(29) + burst + t(13);
  wire [S-1:0] g_rdpre = burst + t(14);
  wire [S-1:0] g_ccdmw = t(15);
  wire [S-1:0] g_rkrd = burst + t(16);
  wire [S-1:0] g_rkwr = burst + t(17);
  wire [S-1:0] g_rfcab = t(18);
  wire [S-1:0] g_rfcpb = t(19);
  wire [S-1:0] g_pbr = t(20);
  wire [S-1:0] g_xp = t(23);
  wire [S-1:0] g_xsr = t(24);
  wire [S-1:0] g_sr = t(25);
  wire bg_org = (csr_bank_org == 2'd2);
  wire pair_org = (csr_bank_org != 2'd0);

  // Elapsed cycles since each command kind, NEVER when none yet
  reg [W-1:0] s_act[0:NRB-1];
  reg [W-1:0] s_pre[0:NRB-1];
  reg [W-1:0] s_rd[0:NRB-1];
  reg [W-1:0] s_wr[0:NRB-1];
  reg [W-1:0] s_mwr[0:NRB-1];
  reg [W-1:0] s_ap[0:NRB-1];
  reg [W-1:0] s_pbk[0:NRB-1];
  reg [S-1:0] ap_need[0:NRB-1];
  reg [NRB-1:0] open_q;
  reg [ROW_W-1:0] row_q[0:NRB-1];
  reg [W-1:0] s_prea[0:NRANK-1];
  reg [W-1:0] s_refab[0:NRANK-1];
  reg [W-1:0] s_refpb[0:NRANK-1];
  reg [W-1:0] s_rd_grp[0:NRANK*4-1];
  reg [W-1:0] s_wr_grp[0:NRANK*4-1];
  reg [W-1:0] s_act_grp[0:NRANK*4-1];
  reg [W-1:0] s_faw[0:NRANK*4-1];
  reg [NRANK-1:0] pd_q;
  reg [NRANK-1:0] sr_q;
  reg [W-1:0] s_pde[0:NRANK-1];
  reg [W-1:0] s_pdx[0:NRANK-1];
  reg [W-1:0] s_sre[0:NRANK-1];
  reg [W-1:0] s_srx[0:NRANK-1];

  // Merge the sequencer's command, which takes slot 0 while the sequencer owns the slots
  wire [1:0] slot_valid = {bnk_slot_valid[1], bnk_slot_valid[0] || seq_cmd_valid};
  wire [7:0] slot_code = {bnk_slot_code[7:4], seq_cmd_valid ? seq_cmd_code : bnk_slot_code[3:0]};
  wire [1:0] slot_rank = {bnk_slot_rank[1], seq_cmd_valid ? seq_cmd_rank : bnk_slot_rank[0]};
  wire [7:0] slot_bank = {bnk_slot_bank[7:4], seq_cmd_valid ? 4'd0 : bnk_slot_bank[3:0]};
  wire [35:0] slot_row = {bnk_slot_row[35:18], seq_cmd_valid ? 18'd0 : bnk_slot_row[17:0]};
  wire [1:0] slot_ap = {bnk_slot_ap[1], bnk_slot_ap[0] && !seq_cmd_valid};

  // Decode both slots
  reg [3:0] code[0:1];
  reg [7:0] rnk[0:1];
  reg [7:0] bnk[0:1];
  reg [7:0] rb[0:1];
  reg [7:0] prb[0:1];
  reg [1:0] grp[0:1];
  reg [ROW_W-1:0] row[0:1];
  reg is_act[0:1];
  reg is_rd[0:1];
  reg is_wr[0:1];
  reg is_col[0:1];
  reg is_pre[0:1];
  reg is_prea[0:1];
  reg is_refab[0:1];
  reg is_refpb[0:1];
  reg is_enter[0:1];
  reg is_exit[0:1];
  reg known[0:1];
  integer s;
  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      code[s] = slot_code[s*4+:4];
      rnk[s] = {7'd0, slot_rank[s]};
      bnk[s] = {4'd0, slot_bank[s*4+:4]};
      rb[s] = rnk[s] * NBANK + bnk[s];
      prb[s] = rnk[s] * NBANK + (bnk[s] ^ 8'd8);
      grp[s] = bg_org ? slot_bank[s*4+:2] : 2'd0;
      row[s] = slot_row[s*18+:ROW_W];
      is_act[s] = slot_valid[s] && code[s] == C_ACT;
      is_rd[s] = slot_valid[s] && code[s] == C_RD;
      is_wr[s] = slot_valid[s] && (code[s] == C_WR || code[s] == C_MWR);
      is_col[s] = is_rd[s] || is_wr[s];
      is_pre[s] = slot_valid[s] && code[s] == C_PRE;
      is_prea[s] = slot_valid[s] && code[s] == C_PREA;
      is_refab[s] = slot_valid[s] && code[s] == C_REFAB;
      is_refpb[s] = slot_valid[s] && code[s] == C_REFPB;
      is_enter[s] = slot_valid[s] && (code[s] == C_PDE || code[s] == C_SRE);
      is_exit[s] = slot_valid[s] && (code[s] == C_PDX || code[s] == C_SRX);
      // Mode-register commands come from the sequencer, which keeps their gaps itself
      known[s] = is_act[s] || is_col[s] || is_pre[s] || is_prea[s] || is_refab[s] || is_refpb[s] ||
          is_enter[s] || is_exit[s] || (s == 0 && seq_cmd_valid && (code[s] == C_MRW || code[s] == C_MRR));
    end
  end

  // Check both slots; slot 1 sees a slot 0 command as zero cycles old
  reg v_slot;
  reg v_state;
  reg v_rcd;
  reg v_rp;
  reg v_ras;
  reg v_rc;
  reg v_rrd;
  reg v_faw;
  reg v_ccd;
  reg v_ccdmw;
  reg v_wtr;
  reg v_rtw;
  reg v_rank;
  reg v_wr;
  reg v_rtp;
  reg v_rfc;
  reg v_pbr;
  reg v_pwr;
  reg [W-1:0] e;
  reg [W-1:0] e2;
  reg [W-1:0] e3;
  reg hit;
  reg ap0;
  reg [S-1:0] gap;
  integer b;
  integer g;
  integer x;
  integer r2;

  // Age of a bank counter as seen by slot s
  function automatic [W-1:0] seen(input [W-1:0] q, input bit zero);
    seen = zero ? {W{1'b0}} : q;
  endfunction

  always @(*) begin
    v_slot = 1'b0;
    v_state = 1'b0;
    v_rcd = 1'b0;
    v_rp = 1'b0;
    v_ras = 1'b0;
    v_rc = 1'b0;
    v_rrd = 1'b0;
    v_faw = 1'b0;
    v_ccd = 1'b0;
    v_ccdmw = 1'b0;
    v_wtr = 1'b0;
    v_rtw = 1'b0;
    v_rank = 1'b0;
    v_wr = 1'b0;
    v_rtp = 1'b0;
    v_rfc = 1'b0;
    v_pbr = 1'b0;
    v_pwr = 1'b0;

    // Slot use
    if (seq_cmd_valid && bnk_slot_valid != 2'b00) v_slot = 1'b1;
    if (slot_valid[1] && !slot_valid[0]) v_slot = 1'b1;
    if (is_col[1]) v_slot = 1'b1;
    if (slot_valid[0] && !known[0]) v_slot = 1'b1;
    if (slot_valid[1] && !known[1]) v_slot = 1'b1;
    if (slot_valid == 2'b11 && !is_col[0] && rnk[0] == rnk[1]) v_slot = 1'b1;
    if (slot_valid[0] && rnk[0] >= NRANK) v_slot = 1'b1;
    if (slot_valid[1] && rnk[1] >= NRANK) v_slot = 1'b1;
    if (slot_valid[0] && bnk[0] >= NBANK) v_slot = 1'b1;
    if (slot_valid[1] && bnk[1] >= NBANK) v_slot = 1'b1;

    // A column command in slot 0 closes its bank early for slot 1 when it auto-precharges
    ap0 = is_col[0] && slot_ap[0];

    for (s = 0; s < 2; s = s + 1) begin
      if (slot_valid[s] && rnk[s] < NRANK && bnk[s] < NBANK) begin

        // Activate
        if (is_act[s]) begin
          hit = (s == 1) && is_act[0] && rb[0] == rb[s];
          if (open_q[rb[s]] && !((s == 1) && ap0 && rb[0] == rb[s])) v_state = 1'b1;
          if (hit) v_state = 1'b1;
          if (s_act[rb[s]] < g_rc) v_rc = 1'b1;
          if (seen(s_pre[rb[s]], (s == 1) && is_pre[0] && rb[0] == rb[s]) < g_rppb) v_rp = 1'b1;
          if (seen(s_prea[rnk[s]], (s == 1) && is_prea[0] && rnk[0] == rnk[s]) < g_rpab)
            v_rp = 1'b1;
          if ((s == 1) && ap0 && rb[0] == rb[s]) v_rp = 1'b1;
          else if (s_ap[rb[s]] < ap_need[rb[s]]) v_rp = 1'b1;
          for (g = 0; g < 4; g = g + 1) begin
            e = seen(s_act_grp[rnk[s]*4+g],
                     (s == 1) && is_act[0] && rnk[0] == rnk[s] && grp[0] == g);
            if (e < ((g == grp[s]) ? g_rrdl : g_rrds)) v_rrd = 1'b1;
          end
          if (seen(s_refpb[rnk[s]], (s == 1) && is_refpb[0] && rnk[0] == rnk[s]) < g_rrdl)
            v_rrd = 1'b1;
          if (s_faw[rnk[s]*4+3] < g_faw) v_faw = 1'b1;
          if (s_refab[rnk[s]] < g_rfcab) v_rfc = 1'b1;
          if (s_pbk[rb[s]] < g_rfcpb) v_rfc = 1'b1;
        end

        // Column commands
        if (is_col[s]) begin
          if (!open_q[rb[s]] || row_q[rb[s]] != row[s]) v_state = 1'b1;
          if (s_act[rb[s]] < g_rcd) v_rcd = 1'b1;
          if (s_refab[rnk[s]] < g_rfcab) v_rfc = 1'b1;
          if (code[s] == C_MWR && s_mwr[rb[s]] < g_ccdmw) v_ccdmw = 1'b1;
          for (x = 0; x < NRANK * 4; x = x + 1) begin
            r2 = x / 4;
            g  = x % 4;
            if (r2 == rnk[s]) begin
              if (is_rd[s]) begin
                if (s_rd_grp[x] < ((g == grp[s]) ? g_ccdl : g_ccds)) v_ccd = 1'b1;
                if (s_wr_grp[x] < ((g == grp[s]) ? g_wtrl : g_wtrs)) v_wtr = 1'b1;
              end else begin
                if (s_wr_grp[x] < ((g == grp[s]) ? g_ccdl : g_ccds)) v_ccd = 1'b1;
              end
            end else begin
              if (is_rd[s]) begin
                if (s_rd_grp[x] < g_rkrd) v_rank = 1'b1;
                if (s_wr_grp[x] < g_rkwr) v_rank = 1'b1;
              end else begin
                if (s_wr_grp[x] < g_rkwr) v_rank = 1'b1;
              end
            end
            if (is_wr[s] && s_rd_grp[x] < g_rtw) v_rtw = 1'b1;
          end
        end

        // Precharge of one bank, or of every bank of the rank
        if (is_pre[s] || is_prea[s]) begin
          if (is_pre[s] && !open_q[rb[s]]) v_state = 1'b1;
          if (s_refab[rnk[s]] < g_rfcab) v_rfc = 1'b1;
          for (b = 0; b < NRB; b = b + 1) begin
            if ((is_pre[s] && b == rb[s]) || (is_prea[s] && b / NBANK == rnk[s])) begin
              hit = (s == 1) && is_col[0] && rb[0] == b;
              if (s_act[b] < g_ras) v_ras = 1'b1;
              if (seen(s_rd[b], hit && is_rd[0]) < g_rdpre) v_rtp = 1'b1;
              if (seen(s_wr[b], hit && is_wr[0]) < g_wrpre) v_wr = 1'b1;
              if (is_prea[s] && hit && slot_ap[0]) v_rp = 1'b1;
              if (is_prea[s] && s_ap[b] != NEVER &&
                  {{(S - W) {1'b0}}, s_ap[b]} + g_rppb < ap_need[b])
                v_rp = 1'b1;
            end
          end
        end

        // Power states: only the matching exit reaches a rank that is down, nothing else before
        // XP after PDX or XSR after SRX, the exit after XP or SR, and no column command of the rank
        // beside an entry
        if (pd_q[rnk[s]]) begin
          if (!(slot_valid[s] && code[s] == (sr_q[rnk[s]] ? C_SRX : C_PDX))) v_pwr = 1'b1;
          if (!sr_q[rnk[s]] && s_pde[rnk[s]] < g_xp) v_pwr = 1'b1;
          if (sr_q[rnk[s]] && s_sre[rnk[s]] < g_sr) v_pwr = 1'b1;
        end else begin
          if (is_exit[s]) v_pwr = 1'b1;
          if (s_pdx[rnk[s]] < g_xp || s_srx[rnk[s]] < g_xsr) v_pwr = 1'b1;
        end
        if (is_enter[s]) begin
          if ((s == 1) && is_col[0] && rnk[0] == rnk[s]) v_pwr = 1'b1;
          if (s_refab[rnk[s]] < g_rfcab) v_rfc = 1'b1;
          if (code[s] == C_SRE) begin
            for (b = 0; b < NRB; b = b + 1) begin
              if (b / NBANK == rnk[s]) begin
                hit = (s == 1) && rb[0] == b;
                if (open_q[b] && !(hit && ap0)) v_state = 1'b1;
                if (hit && (is_act[0] || ap0)) v_state = 1'b1;
                if (s_pre[b] < g_rppb || s_prea[rnk[s]] < g_rpab || s_ap[b] < ap_need[b]) v_rp = 1'b1;
                if (s_pbk[b] < g_rfcpb) v_rfc = 1'b1;
              end
            end
          end
        end

        // Mode-register commands: nothing to the rank during RFCAB
        if (s == 0 && seq_cmd_valid && (code[s] == C_MRW || code[s] == C_MRR)) begin
          if (s_refab[rnk[s]] < g_rfcab) v_rfc = 1'b1;
        end

        // Refresh: target banks closed and precharged, nothing else during tRFC
        if (is_refab[s] || is_refpb[s]) begin
          if (s_refab[rnk[s]] < g_rfcab) v_rfc = 1'b1;
          if (is_refpb[s] && seen(
                  s_refpb[rnk[s]], (s == 1) && is_refpb[0] && rnk[0] == rnk[s]
              ) < g_pbr)
            v_pbr = 1'b1;
          for (b = 0; b < NRB; b = b + 1) begin
            if ((is_refab[s] && b / NBANK == rnk[s]) || (is_refpb[s] && (b == rb[s] ||
                (pair_org && (bnk[s] ^ 8'd8) < NBANK && b == prb[s])))) begin
              hit = (s == 1) && rb[0] == b;
              if (open_q[b] && !(hit && ap0)) v_state = 1'b1;
              if (hit && (is_act[0] || ap0)) v_state = 1'b1;
              if (s_pre[b] < g_rppb || s_prea[rnk[s]] < g_rpab || s_ap[b] < ap_need[b]) v_rp = 1'b1;
              if (s_pbk[b] < g_rfcpb) v_rfc = 1'b1;
            end
          end
        end
      end
    end
  end

  // Track the command history
  integer i;
  reg [S-1:0] close_at;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {NRB{1'b0}};
      for (i = 0; i < NRB; i = i + 1) begin
        s_act[i] <= NEVER;
        s_pre[i] <= NEVER;
        s_rd[i] <= NEVER;
        s_wr[i] <= NEVER;
        s_mwr[i] <= NEVER;
        s_ap[i] <= NEVER;
        s_pbk[i] <= NEVER;
        ap_need[i] <= {S{1'b0}};
      end
      for (i = 0; i < NRANK; i = i + 1) begin
        s_prea[i]  <= NEVER;
        s_refab[i] <= NEVER;
        s_refpb[i] <= NEVER;
        s_pde[i]   <= NEVER;
        s_pdx[i]   <= NEVER;
        s_sre[i]   <= NEVER;
        s_srx[i]   <= NEVER;
      end
      pd_q <= {NRANK{1'b0}};
      sr_q <= {NRANK{1'b0}};
      for (i = 0; i < NRANK * 4; i = i + 1) begin
        s_rd_grp[i] <= NEVER;
        s_wr_grp[i] <= NEVER;
        s_act_grp[i] <= NEVER;
        s_faw[i] <= NEVER;
      end
    end else begin
      for (i = 0; i < NRB; i = i + 1) begin
        s_act[i] <= inc(s_act[i]);
        s_pre[i] <= inc(s_pre[i]);
        s_rd[i]  <= inc(s_rd[i]);
        s_wr[i]  <= inc(s_wr[i]);
        s_mwr[i] <= inc(s_mwr[i]);
        s_ap[i]  <= inc(s_ap[i]);
        s_pbk[i] <= inc(s_pbk[i]);
      end
      for (i = 0; i < NRANK; i = i + 1) begin
        s_prea[i]  <= inc(s_prea[i]);
        s_refab[i] <= inc(s_refab[i]);
        s_refpb[i] <= inc(s_refpb[i]);
        s_pde[i]   <= inc(s_pde[i]);
        s_pdx[i]   <= inc(s_pdx[i]);
        s_sre[i]   <= inc(s_sre[i]);
        s_srx[i]   <= inc(s_srx[i]);
      end
      for (i = 0; i < NRANK * 4; i = i + 1) begin
        s_rd_grp[i] <= inc(s_rd_grp[i]);
        s_wr_grp[i] <= inc(s_wr_grp[i]);
        s_act_grp[i] <= inc(s_act_grp[i]);
        s_faw[i] <= inc(s_faw[i]);
      end
      for (s = 0; s < 2; s = s + 1) begin
        if (slot_valid[s] && rnk[s] < NRANK && bnk[s] < NBANK) begin
          if (is_act[s]) begin
            s_act[rb[s]] <= 1;
            s_act_grp[rnk[s]*4+grp[s]] <= 1;
            open_q[rb[s]] <= 1'b1;
            row_q[rb[s]] <= row[s];
            s_faw[rnk[s]*4+0] <= 1;
            s_faw[rnk[s]*4+1] <= inc(s_faw[rnk[s]*4+0]);
            s_faw[rnk[s]*4+2] <= inc(s_faw[rnk[s]*4+1]);
            s_faw[rnk[s]*4+3] <= inc(s_faw[rnk[s]*4+2]);
          end
          if (is_col[s]) begin
            if (is_rd[s]) begin
              s_rd[rb[s]] <= 1;
              s_rd_grp[rnk[s]*4+grp[s]] <= 1;
            end else begin
              s_wr[rb[s]] <= 1;
              s_wr_grp[rnk[s]*4+grp[s]] <= 1;
            end
            if (code[s] == C_MWR) s_mwr[rb[s]] <= 1;

            // Auto-precharge closes the bank at the later of tRAS and the column recovery
            if (slot_ap[s]) begin
              close_at = is_rd[s] ? g_rdpre : g_wrpre;
              if (g_ras > {{(S - W) {1'b0}}, s_act[rb[s]]} &&
                  g_ras - {{(S - W) {1'b0}}, s_act[rb[s]]} > close_at)
                close_at = g_ras - {{(S - W) {1'b0}}, s_act[rb[s]]};
              s_ap[rb[s]] <= 1;
              ap_need[rb[s]] <= close_at + g_rppb;
              open_q[rb[s]] <= 1'b0;
            end
          end
          if (is_pre[s]) begin
            s_pre[rb[s]]  <= 1;
            open_q[rb[s]] <= 1'b0;
          end
          if (is_prea[s]) begin
            s_prea[rnk[s]] <= 1;
            for (i = 0; i < NRB; i = i + 1) begin
              if (i / NBANK == rnk[s]) open_q[i] <= 1'b0;
            end
          end
          if (is_refab[s]) s_refab[rnk[s]] <= 1;
          if (is_enter[s]) begin
            pd_q[rnk[s]] <= 1'b1;

            // Forget the rank's bank history at SRE. Every bank is closed and precharged by then,
            // and the device refreshes itself, so only SR and XSR bind across self-refresh. This
            // also keeps the rules of an old timing set from being read against a new one.
            if (code[s] == C_SRE) begin
              for (i = 0; i < NRB; i = i + 1) begin
                if (i / NBANK == rnk[s]) begin
                  s_act[i] <= NEVER;
                  s_pre[i] <= NEVER;
                  s_rd[i] <= NEVER;
                  s_wr[i] <= NEVER;
                  s_mwr[i] <= NEVER;
                  s_ap[i] <= NEVER;
                  s_pbk[i] <= NEVER;
                  ap_need[i] <= {S{1'b0}};
                end
              end
              s_prea[rnk[s]]  <= NEVER;
              s_refab[rnk[s]] <= NEVER;
              s_pde[rnk[s]]   <= NEVER;
              s_pdx[rnk[s]]   <= NEVER;
              s_srx[rnk[s]]   <= NEVER;
              s_refpb[rnk[s]] <= NEVER;
              for (i = 0; i < 4; i = i + 1) begin
                s_rd_grp[rnk[s]*4+i] <= NEVER;
                s_wr_grp[rnk[s]*4+i] <= NEVER;
                s_act_grp[rnk[s]*4+i] <= NEVER;
                s_faw[rnk[s]*4+i] <= NEVER;
              end
            end
            sr_q[rnk[s]] <= (code[s] == C_SRE);
            if (code[s] == C_SRE) s_sre[rnk[s]] <= 1;
            else s_pde[rnk[s]] <= 1;
          end
          if (is_exit[s]) begin
            pd_q[rnk[s]] <= 1'b0;
            sr_q[rnk[s]] <= 1'b0;
            if (code[s] == C_SRX) s_srx[rnk[s]] <= 1;
            else s_pdx[rnk[s]] <= 1;
          end
          if (is_refpb[s]) begin
            s_refpb[rnk[s]] <= 1;
            s_pbk[rb[s]] <= 1;
            if (pair_org && (bnk[s] ^ 8'd8) < NBANK) s_pbk[prb[s]] <= 1;
          end
        end
      end
    end
  end

  // One property per timing rule
  a_slot_use :
  assert property (@(posedge clk) disable iff (!rst_n) !v_slot);
  a_bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) !v_state);
  a_rcd :
  assert property (@(posedge clk) disable iff (!rst_n) !v_rcd);
  a_rp :
  assert property (@(posedge clk) disable iff (!rst_n) !v_rp);
  a_ras :
  assert property (@(posedge clk) disable iff (!rst_n) !v_ras);
  a_rc :
  assert property (@(posedge clk) disable iff (!rst_n) !v_rc);
  a_rrd :
  assert property (@(posedge clk) disable iff (!rst_n) !v_rrd);
  a_faw :
  assert property (@(posedge clk) disable iff (!rst_n) !v_faw);
  a_ccd :
  assert property (@(posedge clk) disable iff (!rst_n) !v_ccd);
  a_ccdmw :
  assert property (@(posedge clk) disable iff (!rst_n) !v_ccdmw);
  a_wtr :
  assert property (@(posedge clk) disable iff (!rst_n) !v_wtr);
  a_rtw :
  assert property (@(posedge clk) disable iff (!rst_n) !v_rtw);
  a_rank_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !v_rank);
  a_wr :
  assert property (@(posedge clk) disable iff (!rst_n) !v_wr);
  a_rtp :
  assert property (@(posedge clk) disable iff (!rst_n) !v_rtp);
  a_rfc :
  assert property (@(posedge clk) disable iff (!rst_n) !v_rfc);
  a_pbr :
  assert property (@(posedge clk) disable iff (!rst_n) !v_pbr);
  a_pwr :
  assert property (@(posedge clk) disable iff (!rst_n) !v_pwr);

endmodule
