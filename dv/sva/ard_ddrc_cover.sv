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
    input [15:0] s_rresp,
    input        seq_freq_err,
    input [ 1:0] seq_freq_cause,
    input [15:0] csr_qos_class,
    input        txq_rd_alloc_valid,
    input [ 5:0] txq_rd_alloc_idx,
    input [ 2:0] txq_rd_alloc_port,
    input        txq_rd_alloc_int,
    input [63:0] txq_rq_valid,
    input [63:0] qos_rq_due,
    input [63:0] qos_rq_late,
    input [63:0] qos_rq_aged,
    input [31:0] txq_wq_valid,
    input [31:0] qos_wq_aged
);

  `include "ard_defs.vh"
  `include "ard_regs.vh"

  localparam [2:0] KIND_INTERNAL = 3'd4;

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

  function automatic bit issued_to(input [3:0] code, input rank);
    issued_to = (phy_cmd_valid[0] && slot0_code == code && phy_cmd_rank[0] == rank) ||
        (phy_cmd_valid[1] && slot1_code == code && phy_cmd_rank[1] == rank);
  endfunction

  // Track the class of each read entry
  // Internal entries ride the port 0 slot, so they get a kind of their own.
  reg [2:0] entry_kind[0:63];
  reg [63:0] entry_be;
  reg [63:0] entry_ll;
  reg [63:0] entry_rt;
  reg [63:0] entry_int;
  integer entry;

  always @(posedge clk) begin
    if (txq_rd_alloc_valid) begin
      entry_kind[txq_rd_alloc_idx] <= txq_rd_alloc_int ? KIND_INTERNAL :
          {1'b0, csr_qos_class[txq_rd_alloc_port*2+:2]};
    end
  end

  always @(*) begin
    for (entry = 0; entry < 64; entry = entry + 1) begin
      entry_be[entry] = txq_rq_valid[entry] && entry_kind[entry] == {1'b0, ARD_CLASS_BE};
      entry_ll[entry] = txq_rq_valid[entry] && entry_kind[entry] == {1'b0, ARD_CLASS_LL};
      entry_rt[entry] = txq_rq_valid[entry] && entry_kind[entry] == {1'b0, ARD_CLASS_RT};
      entry_int[entry] = txq_rq_valid[entry] && entry_kind[entry] == KIND_INTERNAL;
    end
  end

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

  // Cover power-down and self-refresh on each rank
  c_pde_rank0: cover property (@(posedge clk) issued_to(ARD_CMD_PDE, 1'b0));
  c_pdx_rank0: cover property (@(posedge clk) issued_to(ARD_CMD_PDX, 1'b0));
  c_sre_rank0: cover property (@(posedge clk) issued_to(ARD_CMD_SRE, 1'b0));
  c_srx_rank0: cover property (@(posedge clk) issued_to(ARD_CMD_SRX, 1'b0));
  c_pde_rank1: cover property (@(posedge clk) issued_to(ARD_CMD_PDE, 1'b1));
  c_pdx_rank1: cover property (@(posedge clk) issued_to(ARD_CMD_PDX, 1'b1));
  c_sre_rank1: cover property (@(posedge clk) issued_to(ARD_CMD_SRE, 1'b1));
  c_srx_rank1: cover property (@(posedge clk) issued_to(ARD_CMD_SRX, 1'b1));

  // Cover each refused frequency switch
  c_freq_err_busy: cover property (@(posedge clk) seq_freq_err && seq_freq_cause == ARD_FREQ_CAUSE_BUSY);
  c_freq_err_set: cover property (@(posedge clk) seq_freq_err && seq_freq_cause == ARD_FREQ_CAUSE_SET);
  c_freq_err_timeout: cover property (@(posedge clk) seq_freq_err && seq_freq_cause == ARD_FREQ_CAUSE_TIMEOUT);

  // Cover due, late and aged read entries
  // Only a real-time port has a deadline, and an internal fill is made due for the read that waits on it.
  c_due_rt: cover property (@(posedge clk) |(qos_rq_due & entry_rt));
  c_due_internal: cover property (@(posedge clk) |(qos_rq_due & entry_int));
  c_late_rt: cover property (@(posedge clk) |(qos_rq_late & entry_rt));
  c_late_rt_waiting: cover property (@(posedge clk) |(qos_rq_late & ~qos_rq_due & entry_rt));
  c_aged_be: cover property (@(posedge clk) |(qos_rq_aged & entry_be));
  c_aged_ll: cover property (@(posedge clk) |(qos_rq_aged & entry_ll));
  c_aged_rt: cover property (@(posedge clk) |(qos_rq_aged & entry_rt));
  c_aged_write: cover property (@(posedge clk) |(qos_wq_aged & txq_wq_valid));

endmodule

// QoS unit cover points

module ard_qos_cover (
    input       clk,
    input       rst_n,
    input       rd_park,
    input       wr_park,
    input [7:0] rd_held_by_limit
);

  // Cover the park register of each insert path
  c_park_read: cover property (@(posedge clk) rst_n && rd_park);
  c_park_write: cover property (@(posedge clk) rst_n && wr_park);

  // Cover a port read held at its outstanding-read limit
  c_max_rd_limit: cover property (@(posedge clk) rst_n && |rd_held_by_limit);

endmodule

module ard_qos_bucket_cover (
    input        clk,
    input        rst_n,
    input [15:0] csr_rate,
    input        bucket_ok
);

  // Cover a regulated port that runs out of tokens
  c_bucket_empty: cover property (@(posedge clk) disable iff (!rst_n) csr_rate != 16'd0 && $fell(bucket_ok));

endmodule

// Frequency switch cover points

module ard_seq_cover (
    input       clk,
    input       rst_n,
    input [7:0] switch_state
);

  // Cover each state of the switch, in sequence order
  c_switch_drain: cover property (@(posedge clk) rst_n && switch_state[0]);
  c_switch_hold: cover property (@(posedge clk) rst_n && switch_state[1]);
  c_switch_prea: cover property (@(posedge clk) rst_n && switch_state[2]);
  c_switch_sre: cover property (@(posedge clk) rst_n && switch_state[3]);
  c_switch_phy: cover property (@(posedge clk) rst_n && switch_state[4]);
  c_switch_load: cover property (@(posedge clk) rst_n && switch_state[5]);
  c_switch_srx: cover property (@(posedge clk) rst_n && switch_state[6]);
  c_switch_exit: cover property (@(posedge clk) rst_n && switch_state[7]);

endmodule

// Counter cover points

module ard_csr_cnt_cover (
    input       clk,
    input       rst_n,
    input       cnt_run,
    input [6:0] category
);

  // Cover a counted cycle of each category
  c_count_read: cover property (@(posedge clk) rst_n && cnt_run && category[0]);
  c_count_write: cover property (@(posedge clk) rst_n && cnt_run && category[1]);
  c_count_refresh: cover property (@(posedge clk) rst_n && cnt_run && category[2]);
  c_count_turnaround: cover property (@(posedge clk) rst_n && cnt_run && category[3]);
  c_count_bank: cover property (@(posedge clk) rst_n && cnt_run && category[4]);
  c_count_command: cover property (@(posedge clk) rst_n && cnt_run && category[5]);
  c_count_no_request: cover property (@(posedge clk) rst_n && cnt_run && category[6]);

endmodule

// ECC cache lookup cover points

module ard_ecc_cache_look_cover (
    input clk,
    input rst_n,
    input request,
    input flush_slot,
    input write,
    input hit,
    input allowed,
    input room,
    input hit_taken,
    input inherit,
    input victim_ok,
    input victim_clean,
    input victim_valid,
    input granted,
    input ready,
    input pin,
    input alloc,
    input fill,
    input write_back,
    input invalidate
);

  wire lookup = rst_n && request && !flush_slot;

  // Cover hits and misses
  c_cache_read_hit_ready: cover property (@(posedge clk) lookup && !write && hit && granted && ready);
  c_cache_read_hit_fill: cover property (@(posedge clk) lookup && !write && hit && granted && fill);
  c_cache_write_hit: cover property (@(posedge clk) lookup && write && hit && granted);
  c_cache_read_alloc_invalid: cover property (@(posedge clk) lookup && !write && alloc && !victim_valid);
  c_cache_read_alloc_clean: cover property (@(posedge clk) lookup && !write && alloc && victim_valid);
  c_cache_write_alloc_invalid: cover property (@(posedge clk) lookup && write && alloc && !victim_valid);
  c_cache_write_alloc_clean: cover property (@(posedge clk) lookup && write && alloc && victim_valid);

  // Cover refusals and the write-backs they start
  c_cache_dirty_victim: cover property (@(posedge clk) lookup && !hit && allowed && victim_ok && !victim_clean &&
      write_back && !granted);
  c_cache_limit_refused: cover property (@(posedge clk) lookup && !allowed && !granted);
  c_cache_limit_write_back: cover property (@(posedge clk) lookup && !allowed && write_back && !granted);

  // Cover writes that inherit a late read's priority
  c_cache_inherit: cover property (@(posedge clk) lookup && inherit && granted);
  c_cache_inherit_past_limit: cover property (@(posedge clk) lookup && inherit && granted && !room && !hit_taken);

  // Cover the flush
  c_cache_flush_write_back: cover property (@(posedge clk) rst_n && flush_slot && write_back);
  c_cache_flush_drop: cover property (@(posedge clk) rst_n && flush_slot && invalidate);
  c_cache_flush_refusal: cover property (@(posedge clk) rst_n && request && flush_slot);

endmodule

// ECC cache event cover points

module ard_ecc_cache_cover (
    input clk,
    input rst_n,
    input read_issue,
    input write_check,
    input write_unpin,
    input fill_beat,
    input fill_retry,
    input write_back_issue,
    input write_back_free
);

  // Cover the issue and data-path events
  c_cache_rd_issue: cover property (@(posedge clk) rst_n && read_issue);
  c_cache_write_check: cover property (@(posedge clk) rst_n && write_check);
  c_cache_write_unpin: cover property (@(posedge clk) rst_n && write_unpin);
  c_cache_fill_beat: cover property (@(posedge clk) rst_n && fill_beat);
  c_cache_fill_retry: cover property (@(posedge clk) rst_n && fill_retry);
  c_cache_write_back_issue: cover property (@(posedge clk) rst_n && write_back_issue);
  c_cache_write_back_free: cover property (@(posedge clk) rst_n && write_back_free);
  c_cache_write_back_kept: cover property (@(posedge clk) rst_n && write_back_issue && !write_back_free);

endmodule

// Cover points of the queue-side ECC requests

module ard_txq_ecc_cover (
    input         clk,
    input         rst_n,
    input         ecc_en,
    input [ 63:0] rq_valid,
    input [127:0] rq_kind,
    input [447:0] rq_rbl,
    input [ 31:0] wq_elig,
    input [ 31:0] wq_early_q,
    input [ 31:0] wq_ok_q,
    input [ 31:0] wq_busy_q,
    input [ 31:0] wq_inherit,
    input         wr_room_q
);

  // Find the writes that have an RMW fill queued, that is the sub-word writes
  logic [31:0] subword;
  always_comb begin
    subword = 32'd0;
    for (int r = 0; r < 64; r++)
      if (rq_valid[r] && rq_kind[r*2+:2] == 2'd3 && !rq_rbl[r*7+6]) subword[rq_rbl[r*7+:5]] = 1'b1;
  end

  // General write lookups that are due to be asked, and kept back only by the cap
  wire [31:0] general_wait = (wq_elig | wq_early_q) & ~wq_ok_q & ~wq_busy_q & ~wq_inherit;

  // Cover the cap of eight writes full while a sub-word write waits for its line
  c_lookup_cap_subword: cover property (@(posedge clk) rst_n && ecc_en && !wr_room_q && |(general_wait & subword));

endmodule

bind ard_ddrc ard_ddrc_cover u_cover (
    .clk               (clk),
    .rst_core_n        (rst_core_n),
    .phy_cmd_valid     (phy_cmd_valid),
    .phy_cmd_code      (phy_cmd_code),
    .phy_cmd_rank      (phy_cmd_rank),
    .phy_wr_valid      (phy_wr_valid),
    .phy_rd_valid      (phy_rd_valid),
    .txq_fwd_valid     (txq_fwd_valid),
    .txq_mrg_valid     (txq_mrg_valid),
    .txq_free_valid    (txq_free_valid),
    .qos_wr_ins_valid  (qos_wr_ins_valid),
    .txq_wr_ins_ready  (txq_wr_ins_ready),
    .txq_rd_dep_wr     (txq_rd_dep_wr),
    .ref_urgent        (ref_urgent),
    .phy_fault         (phy_fault),
    .s_awvalid         (s_awvalid),
    .s_arvalid         (s_arvalid),
    .s_rvalid          (s_rvalid),
    .s_rresp           (s_rresp),
    .seq_freq_err      (seq_freq_err),
    .seq_freq_cause    (seq_freq_cause),
    .csr_qos_class     (csr_qos_class),
    .txq_rd_alloc_valid(txq_rd_alloc_valid),
    .txq_rd_alloc_idx  (txq_rd_alloc_idx),
    .txq_rd_alloc_port (txq_rd_alloc_port),
    .txq_rd_alloc_int  (txq_rd_alloc_int),
    .txq_rq_valid      (txq_rq_valid),
    .qos_rq_due        (qos_rq_due),
    .qos_rq_late       (qos_rq_late),
    .qos_rq_aged       (qos_rq_aged),
    .txq_wq_valid      (txq_wq_valid),
    .qos_wq_aged       (qos_wq_aged)
);

bind ard_qos ard_qos_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_park         (rd_park),
    .wr_park         (wr_park),
    .rd_held_by_limit(axi_rd_valid & ~rd_limit_ok)
);

bind ard_qos_bucket ard_qos_bucket_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .csr_rate (csr_rate),
    .bucket_ok(bucket_ok)
);

bind ard_seq ard_seq_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .switch_state({seq_state_q == ST_FEXIT, seq_state_q == ST_FSRX, seq_state_q == ST_FLOAD,
                   seq_state_q == ST_FPHY, seq_state_q == ST_FSRE, seq_state_q == ST_FPREA,
                   seq_state_q == ST_FHOLD, seq_state_q == ST_FDRAIN})
);

bind ard_csr_cnt ard_csr_cnt_cover u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .cnt_run (cnt_run),
    .category(s2_cat_q)
);

bind ard_ecc_cache_look ard_ecc_cache_look_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (s1_valid),
    .flush_slot  (s1_flush),
    .write       (s1_wr),
    .hit         (s2_hit),
    .allowed     (s2_allowed),
    .room        (s2_room),
    .hit_taken   (s2_hit_taken),
    .inherit     (s1_inherit),
    .victim_ok   (s2_vic_ok),
    .victim_clean(s2_vic_clean),
    .victim_valid(line_valid_q[s1_vic]),
    .granted     (rsp_ok),
    .ready       (rsp_ready),
    .pin         (op_pin),
    .alloc       (op_alloc),
    .fill        (op_fill),
    .write_back  (op_wb),
    .invalidate  (op_inval)
);

bind ard_ecc_cache ard_ecc_cache_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .read_issue      (rdi_valid && rdi_pinned),
    .write_check     (|wchk_line_hot),
    .write_unpin     (wchk_pop),
    .fill_beat       (csr_ecc_en && dp_fill_valid),
    .fill_retry      (fill_last && fill_any_err),
    .write_back_issue(wri_ecc_wb),
    .write_back_free (wri_ecc_wb && line_valid_q[wri_wb_line] && !valid_d[wri_wb_line])
);

bind ard_txq_ecc ard_txq_ecc_cover u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .ecc_en    (ecc_en),
    .rq_valid  (rq_valid),
    .rq_kind   (rq_kind),
    .rq_rbl    (rq_rbl),
    .wq_elig   (wq_elig),
    .wq_early_q(wq_early_q),
    .wq_ok_q   (wq_ok_q),
    .wq_busy_q (wq_busy_q),
    .wq_inherit(wq_inherit),
    .wr_room_q (wr_room_q)
);
