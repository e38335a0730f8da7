// Refresh count checker

module ard_ref_bound_sva #(
    parameter int TW = 16
) (
    input             clk,
    input             rst_n,
    input      [32*16-1:0] csr_tim_act,
    input             csr_ref_en,
    input      [ 3:0] csr_ref_limit,
    input             csr_ref_per_bank,
    input             csr_two_ranks,
    input             seq_running,
    input             seq_ref_hold,
    input             seq_ref_restart,
    input      [ 1:0] bnk_ev_valid,
    input      [ 7:0] bnk_ev_code,
    input      [ 1:0] bnk_ev_rank,
    input      [ 1:0] ref_req,
    input      [ 1:0] ref_urgent,
    input      [ 1:0] ref_pwr_valid,
    input      [ 7:0] ref_pwr_code,
    input      [ 4:0] ref_credit0,
    input      [ 4:0] ref_credit1
);

  localparam [3:0] C_REFAB = 4'd7, C_REFPB = 4'd8;
  localparam [3:0] C_SRE = 4'd11, C_SRX = 4'd12, C_PDE = 4'd13, C_PDX = 4'd14;

  // REFI is field 21 and REFIPB field 22 of the active set
  wire [TW-1:0] interval = csr_ref_per_bank ? csr_tim_act[22*16+:TW] : csr_tim_act[21*16+:TW];
  wire signed [6:0] limit = {3'b000, (csr_ref_limit > 4'd8) ? 4'd8 : csr_ref_limit};
  wire signed [6:0] owed_max = (limit == 7'sd0) ? 7'sd1 : limit;
  wire [1:0] present = {csr_two_ranks, 1'b1};
  wire signed [6:0] credit[0:1];
  assign credit[0] = {{2{ref_credit0[4]}}, ref_credit0};
  assign credit[1] = {{2{ref_credit1[4]}}, ref_credit1};

  // Decode the issued commands per rank
  reg [1:0] done_cnt[0:1];
  reg [1:0] ev_pde;
  reg [1:0] ev_sre;
  reg [1:0] ev_exit;
  integer r;
  integer slot;
  always @(*) begin
    for (r = 0; r < 2; r = r + 1) begin
      done_cnt[r] = 2'd0;
      ev_pde[r]   = 1'b0;
      ev_sre[r]   = 1'b0;
      ev_exit[r]  = 1'b0;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (bnk_ev_valid[slot] && bnk_ev_rank[slot] == r[0]) begin
          case (bnk_ev_code[slot*4+:4])
            C_REFAB, C_REFPB: done_cnt[r] = done_cnt[r] + 2'd1;
            C_PDE: ev_pde[r] = 1'b1;
            C_SRE: ev_sre[r] = 1'b1;
            C_SRX, C_PDX: ev_exit[r] = 1'b1;
            default: ;
          endcase
        end
      end
    end
  end

  // Count intervals from the start points: the first cycle of running after reset, the cycle
  // of a restart after a frequency switch, and the SRX of a rank in self-refresh. Rank 1 is
  // staggered by half an interval after the first two. The count stops from SRE to SRX.
  reg started_q;
  reg [1:0] down_q;
  reg [1:0] sref_q;
  reg [TW-1:0] phase_q[0:1];
  reg [TW-1:0] len_q[0:1];
  reg signed [6:0] owed_q[0:1];
  reg [1:0] limit_wait_q;
  wire limit_moving;
  reg [1:0] owed_within;
  reg [3:0] limit_q;
  reg [1:0] gate_q;
  reg hold_q;
  wire start_all = (seq_running && !started_q) || seq_ref_restart;
  reg [1:0] counting;
  reg [1:0] ended;
  reg [1:0] restart;
  always @(*) begin
    for (r = 0; r < 2; r = r + 1) begin
      counting[r] = started_q && csr_ref_en && present[r] && !sref_q[r];
      ended[r] = counting[r] && ({1'b0, phase_q[r]} + 1'b1 >= {1'b0, len_q[r]});
      restart[r] = ev_exit[r] && sref_q[r];
      owed_within[r] = owed_q[r] <= owed_max && owed_q[r] >= -limit;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      down_q <= 2'b00;
      sref_q <= 2'b00;
      limit_wait_q <= 2'b00;
      limit_q <= 4'd0;
      gate_q <= 2'b00;
      hold_q <= 1'b0;
      for (r = 0; r < 2; r = r + 1) begin
        phase_q[r] <= {TW{1'b0}};
        len_q[r]   <= {TW{1'b0}};
        owed_q[r]  <= 7'sd0;
      end
    end else begin
      if (seq_running) started_q <= 1'b1;
      limit_q <= csr_ref_limit;
      limit_wait_q <= limit_moving ? 2'b11 : limit_wait_q & ~owed_within;
      hold_q <= seq_ref_hold;
      for (r = 0; r < 2; r = r + 1) begin
        gate_q[r] <= started_q && csr_ref_en && present[r] && !seq_ref_hold && !down_q[r];
        if (seq_ref_restart || ev_exit[r]) begin
          down_q[r] <= 1'b0;
          sref_q[r] <= 1'b0;
        end else if (ev_pde[r] || ev_sre[r]) begin
          down_q[r] <= 1'b1;
          sref_q[r] <= ev_sre[r];
        end
        if (start_all) begin
          phase_q[r] <= {TW{1'b0}};
          len_q[r]   <= (r == 0) ? interval : interval >> 1;
        end else if (restart[r]) begin
          phase_q[r] <= {TW{1'b0}};
          len_q[r]   <= interval;
        end else if (ended[r]) begin
          phase_q[r] <= {TW{1'b0}};
          len_q[r]   <= interval;
        end else if (counting[r]) begin
          phase_q[r] <= phase_q[r] + 1'b1;
        end
        if (seq_ref_restart || restart[r]) owed_q[r] <= 7'sd0;
        else owed_q[r] <= owed_q[r] + {6'd0, ended[r]} - {5'd0, done_cnt[r]};
      end
    end
  end

  // Leave a rank's limit checks off from the cycle the limit register changes until its owed count,
  // taken after the unit has seen the new limit, is within it. A lowered limit can find the count
  // outside it, and the specification gives no time for the count to come back.
  assign limit_moving = started_q && csr_ref_limit != limit_q;

  // Properties of each rank
  genvar g;
  for (g = 0; g < 2; g = g + 1) begin : g_rank

    // The unit's credit is the owed count
    a_owed_count :
    assert property (@(posedge clk) disable iff (!rst_n) !present[g] || credit[g] == owed_q[g]);

    // Postponement and pull-in stay within the limit. The sequencer's SRE and SRX of a frequency switch
    // do not reach the unit, so its count runs on while the ranks are in self-refresh for the handshake
    // and starts again from zero at the exit. The upper bound is therefore left off while refresh is
    // held.
    a_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n || limit_moving || limit_wait_q[g])
        seq_ref_hold || owed_q[g] <= owed_max);
    a_pull_in :
    assert property (@(posedge clk) disable iff (!rst_n || limit_moving || limit_wait_q[g]) owed_q[g] >= -limit);

    // A rank enters self-refresh owing at most one refresh
    a_sre_owed :
    assert property (@(posedge clk) disable iff (!rst_n) !ev_sre[g] || owed_q[g] <= 7'sd1);

    // Power entry is requested only with nothing owed
    a_enter_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(ref_pwr_valid[g] && (ref_pwr_code[g*4+:4] == C_PDE || ref_pwr_code[g*4+:4] == C_SRE)) ||
        owed_q[g] <= 7'sd0);

    // Urgent exactly at the limit, a request while owed, none past the pull-in limit, and none
    // while refresh is held or the rank is down
    a_urgent_at_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        ref_urgent[g] == (gate_q[g] && owed_q[g] > 7'sd0 && owed_q[g] >= $signed(
        {3'b000, (limit_q > 4'd8) ? 4'd8 : limit_q}
    )));
    a_req_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(gate_q[g] && owed_q[g] > 7'sd0) || ref_req[g]);
    a_req_pull_in :
    assert property (@(posedge clk) disable iff (!rst_n) !ref_req[g] || owed_q[g] > -$signed(
        {3'b000, (limit_q > 4'd8) ? 4'd8 : limit_q}
    ));
    a_req_gated :
    assert property (@(posedge clk) disable iff (!rst_n) !ref_req[g] || gate_q[g]);
  end

endmodule
