// Cover points of the test plan

module ard_ddrc_cover (
    input        clk,
    input        rst_core_n,
    input [ 1:0] phy_cmd_valid,
    input [ 7:0] phy_cmd_code,
    input [ 1:0] phy_cmd_rank,
    input        phy_wr_valid,
    input        phy_rd_valid,
    input        txq_fwd_valid,
    input        txq_mrg_valid,
    input        txq_free_valid,
    input        qos_wr_ins_valid,
    input        txq_wr_ins_ready,
    input        txq_rd_dep_wr,
    input [ 1:0] ref_urgent,
    input        phy_fault,
    input [ 7:0] s_awvalid,
    input [ 7:0] s_arvalid,
    input [ 7:0] s_rvalid,
    input [15:0] s_rresp
);

  `include "ard_defs.vh"

  // Name the two slots
  wire [3:0] slot0_code = phy_cmd_code[3:0];
  wire [3:0] slot1_code = phy_cmd_code[7:4];
  wire slot0_col = phy_cmd_valid[0] && (slot0_code == ARD_CMD_RD || slot0_code == ARD_CMD_WR ||
      slot0_code == ARD_CMD_MWR);
  wire slot1_row = phy_cmd_valid[1] && (slot1_code == ARD_CMD_ACT || slot1_code == ARD_CMD_PRE ||
      slot1_code == ARD_CMD_PREA || slot1_code == ARD_CMD_REFAB || slot1_code == ARD_CMD_REFPB);

  function automatic bit issued(input [3:0] code);
    issued = (phy_cmd_valid[0] && slot0_code == code) || (phy_cmd_valid[1] && slot1_code == code);
  endfunction

  // Cover every command code that the controller issues in this release
  c_cmd_act: cover property (@(posedge clk) issued(ARD_CMD_ACT));
  c_cmd_rd: cover property (@(posedge clk) issued(ARD_CMD_RD));
  c_cmd_wr: cover property (@(posedge clk) issued(ARD_CMD_WR));
  c_cmd_mwr: cover property (@(posedge clk) issued(ARD_CMD_MWR));
  c_cmd_pre: cover property (@(posedge clk) issued(ARD_CMD_PRE));
  c_cmd_prea: cover property (@(posedge clk) issued(ARD_CMD_PREA));
  c_cmd_refab: cover property (@(posedge clk) issued(ARD_CMD_REFAB));
  c_cmd_refpb: cover property (@(posedge clk) issued(ARD_CMD_REFPB));
  c_cmd_mrw: cover property (@(posedge clk) issued(ARD_CMD_MRW));
  c_cmd_mrr: cover property (@(posedge clk) issued(ARD_CMD_MRR));

  // Cover two commands in one cycle
  c_two_slots: cover property (@(posedge clk) slot0_col && slot1_row);

  // Cover read and write data on the bus in one cycle at the PHY boundary
  c_rd_wr_same_cycle: cover property (@(posedge clk) phy_wr_valid && phy_rd_valid);

  // Cover a command to the second rank
  c_rank1: cover property (@(posedge clk) phy_cmd_valid[0] && phy_cmd_rank[0]);

  // Cover forwarding, merging and adoption
  c_forward: cover property (@(posedge clk) txq_fwd_valid);
  c_merge_copy: cover property (@(posedge clk) txq_mrg_valid);
  c_merge_adopt: cover property (@(posedge clk) txq_free_valid);

  // Cover a write held at insert and a read waiting for a write
  c_write_held: cover property (@(posedge clk) qos_wr_ins_valid && !txq_wr_ins_ready);
  c_read_waits_write: cover property (@(posedge clk) txq_rd_dep_wr);

  // Cover a refresh at the postponement limit
  c_ref_urgent: cover property (@(posedge clk) |ref_urgent);

  // Cover a PHY fault and an error response
  c_phy_fault: cover property (@(posedge clk) phy_fault);
  c_r_slverr: cover property (@(posedge clk) s_rvalid[0] && s_rresp[1:0] == ARD_RESP_SLVERR);
  c_r_decerr: cover property (@(posedge clk) |s_rvalid && (s_rresp[1:0] == ARD_RESP_DECERR ||
      s_rresp[3:2] == ARD_RESP_DECERR || s_rresp[5:4] == ARD_RESP_DECERR || s_rresp[7:6] == ARD_RESP_DECERR));

  // Cover requests presented while the block is in reset
  c_request_in_reset: cover property (@(posedge clk) !rst_core_n && (|s_awvalid || |s_arvalid));

endmodule

bind ard_ddrc ard_ddrc_cover u_cover (
    .clk             (clk),
    .rst_core_n      (rst_core_n),
    .phy_cmd_valid   (phy_cmd_valid),
    .phy_cmd_code    (phy_cmd_code),
    .phy_cmd_rank    (phy_cmd_rank),
    .phy_wr_valid    (phy_wr_valid),
    .phy_rd_valid    (phy_rd_valid),
    .txq_fwd_valid   (txq_fwd_valid),
    .txq_mrg_valid   (txq_mrg_valid),
    .txq_free_valid  (txq_free_valid),
    .qos_wr_ins_valid(qos_wr_ins_valid),
    .txq_wr_ins_ready(txq_wr_ins_ready),
    .txq_rd_dep_wr   (txq_rd_dep_wr),
    .ref_urgent      (ref_urgent),
    .phy_fault       (phy_fault),
    .s_awvalid       (s_awvalid),
    .s_arvalid       (s_arvalid),
    .s_rvalid        (s_rvalid),
    .s_rresp         (s_rresp)
);
