// Look-ahead export of the bank unit

module ard_bnk_soon (
    clk,
    rst_n,
    bg_org,
    ld_rcd,
    ev_act,
    col_near,
    act_near,
    pre_near,
    rd_next_near,
    wr_next_near,
    rrd_near,
    faw_near,
    faw_ptr_q,
    pbr_near,
    rfc_near,
    pwr_near,
    pdown_q,
    bnk_rd_soon,
    bnk_wr_soon,
    bnk_act_soon,
    bnk_pre_soon,
    bnk_rowtmr_soon,
    bnk_prea_soon,
    bnk_pbr_soon
);

  // Shared definitions, of which each unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NRB = ARD_NRANK * ARD_NBANK;
  localparam NGRP = 4;
  localparam NFAW = 4;
  localparam CNT_W = 10;

  input clk;
  input rst_n;
  input bg_org;
  input [CNT_W-1:0] ld_rcd;
  input [NRB-1:0] ev_act;
  input [NRB-1:0] col_near;
  input [NRB-1:0] act_near;
  input [NRB-1:0] pre_near;
  input [ARD_NRANK*NGRP-1:0] rd_next_near;
  input [ARD_NRANK*NGRP-1:0] wr_next_near;
  input [ARD_NRANK*NGRP-1:0] rrd_near;
  input [ARD_NRANK*NFAW-1:0] faw_near;
  input [ARD_NRANK*2-1:0] faw_ptr_q;
  input [ARD_NRANK-1:0] pbr_near;
  input [ARD_NRANK-1:0] rfc_near;
  input [ARD_NRANK-1:0] pwr_near;
  input [ARD_NRANK-1:0] pdown_q;

  output reg [NRB-1:0] bnk_rd_soon;
  output reg [NRB-1:0] bnk_wr_soon;
  output reg [NRB-1:0] bnk_act_soon;
  output reg [NRB-1:0] bnk_pre_soon;
  output reg [NRB-1:0] bnk_rowtmr_soon;
  output reg [ARD_NRANK-1:0] bnk_prea_soon;
  output reg [ARD_NRANK-1:0] bnk_pbr_soon;

  integer i;
  integer k;

  // Export look-ahead bits to the scheduler. A rank in a power state offers no column or
  // activate until its exit has been issued and the exit time is nearly over.
  wire [ARD_NRANK-1:0] pwr_soon = pwr_near & ~pdown_q;
  reg [1:0] soon_grp;
  reg [2:0] soon_rg;
  reg [NRB-1:0] rd_soon;
  wire [NRB-1:0] col_next_near = col_near & ~(ev_act &{NRB{ld_rcd > 1}});
  reg [NRB-1:0] wr_soon;
  reg [NRB-1:0] act_soon;
  reg [ARD_NRANK-1:0] prea_soon;
  always @* begin
    for (i = 0; i < NRB; i = i + 1) begin
      soon_grp = bg_org ? i[1:0] : 2'd0;
      soon_rg = {i[ARD_BANK_W], soon_grp};
      rd_soon[i] = col_next_near[i] && rd_next_near[soon_rg] && pwr_soon[i[ARD_BANK_W]];
      wr_soon[i] = col_next_near[i] && wr_next_near[soon_rg] && pwr_soon[i[ARD_BANK_W]];
      act_soon[i] = act_near[i] && rrd_near[soon_rg] && pwr_soon[i[ARD_BANK_W]] &&
          faw_near[{i[ARD_BANK_W], faw_ptr_q[i[ARD_BANK_W]*2+:2]}];
    end
    for (k = 0; k < ARD_NRANK; k = k + 1) begin
      prea_soon[k] = (&pre_near[k*ARD_NBANK+:ARD_NBANK]) && rfc_near[k];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnk_rd_soon <= {NRB{1'b0}};
      bnk_wr_soon <= {NRB{1'b0}};
      bnk_act_soon <= {NRB{1'b0}};
      bnk_pre_soon <= {NRB{1'b0}};
      bnk_rowtmr_soon <= {NRB{1'b0}};
      bnk_prea_soon <= {ARD_NRANK{1'b0}};
      bnk_pbr_soon <= {ARD_NRANK{1'b0}};
    end else begin
      bnk_rd_soon <= rd_soon;
      bnk_wr_soon <= wr_soon;
      bnk_act_soon <= act_soon;
      bnk_pre_soon <= pre_near;
      bnk_rowtmr_soon <= act_near;
      bnk_prea_soon <= prea_soon;
      bnk_pbr_soon <= pbr_near;
    end
  end

endmodule
