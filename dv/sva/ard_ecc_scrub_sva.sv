// Scrubber and error log checks

module ard_ecc_scrub_sva (
    input        clk,
    input        rst_n,
    input        csr_ecc_en,
    input        csr_bl32,
    input        scrub_req_valid,
    input        scrub_req_ready,
    input        scrub_req_write,
    input [27:0] scrub_req_laddr,
    input [63:0] scrub_req_mask,
    input [ 1:0] scrub_req_src,
    input        dp_scrub_rd_done,
    input [ 2:0] scrub_state
);

  localparam [1:0] SRC_SCRUB = 2'd2;
  localparam [1:0] SRC_ZERO = 2'd3;
  localparam [2:0] ST_RD_WAIT = 3'd2;

  // Requests hold until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_req_valid && !scrub_req_ready |=> scrub_req_valid && $stable(
      scrub_req_write
  ) && $stable(
      scrub_req_laddr
  ) && $stable(
      scrub_req_mask
  ) && $stable(
      scrub_req_src
  ))
  else $error("ard_ecc_scrub: request changed before it was taken");

  // Writes are init writes of whole accesses or masked scrub write-backs
  a_write_src :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_req_valid && scrub_req_write |-> (scrub_req_src == SRC_ZERO) || (scrub_req_src == SRC_SCRUB))
  else $error("ard_ecc_scrub: write with a foreign source");

  a_init_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_req_valid && scrub_req_write && (scrub_req_src == SRC_ZERO) |-> &scrub_req_mask)
  else $error("ard_ecc_scrub: init write does not cover its access");

  a_wb_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_req_valid && scrub_req_write && (scrub_req_src == SRC_SCRUB) |->
      (scrub_req_mask != 64'd0) && !(csr_bl32 ? &scrub_req_mask : &scrub_req_mask[31:0]))
  else $error("ard_ecc_scrub: scrub write-back is empty or not a masked write");

  // Reads only with ECC on, aligned to the access
  a_read_ecc_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_req_valid && !scrub_req_write |-> csr_ecc_en && (!csr_bl32 || !scrub_req_laddr[0]))
  else $error("ard_ecc_scrub: scrub read with ECC off or misaligned");

  // Read results arrive only for the one read in flight
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dp_scrub_rd_done |-> scrub_state == ST_RD_WAIT)
  else $error("ard_ecc_scrub: scrub read result without a read in flight");

endmodule

module ard_ecc_log_sva (
    input        clk,
    input        rst_n,
    input        log_cnt_clear,
    input [31:0] log_ce_count,
    input [31:0] log_ue_count,
    input [ 1:0] dp_err_valid,
    input        log_valid
);

  // Counters only grow, by at most two a cycle, until cleared
  a_counts_grow :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      log_cnt_clear
  ) |-> (log_ce_count >= $past(
      log_ce_count
  )) && (log_ue_count >= $past(
      log_ue_count
  )) && (log_ce_count - $past(
      log_ce_count
  ) <= 32'd2) && (log_ue_count - $past(
      log_ue_count
  ) <= 32'd2))
  else $error("ard_ecc_log: counter stepped back or jumped");

  // An error is never lost from an empty log
  a_first_logged :
  assert property (@(posedge clk) disable iff (!rst_n) (dp_err_valid != 2'b00) |=> log_valid)
  else $error("ard_ecc_log: error not logged");

endmodule

bind ard_ecc_scrub ard_ecc_scrub_sva u_scrub_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .csr_ecc_en      (csr_ecc_en),
    .csr_bl32        (csr_bl32),
    .scrub_req_valid (scrub_req_valid),
    .scrub_req_ready (scrub_req_ready),
    .scrub_req_write (scrub_req_write),
    .scrub_req_laddr (scrub_req_laddr),
    .scrub_req_mask  (scrub_req_mask),
    .scrub_req_src   (scrub_req_src),
    .dp_scrub_rd_done(dp_scrub_rd_done),
    .scrub_state     (scrub_state_q)
);

bind ard_ecc_log ard_ecc_log_sva u_log_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .log_cnt_clear(log_cnt_clear),
    .log_ce_count (log_ce_count),
    .log_ue_count (log_ue_count),
    .dp_err_valid (dp_err_valid),
    .log_valid    (log_valid)
);
