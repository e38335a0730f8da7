// Data path and scrubber for an equivalence job

module eqv_dp_scrub (
    input         clk,
    input         rst_n,
    input         csr_ecc_en,
    input         csr_bl32,
    input         csr_scrub_en,
    input         csr_scrub_init,
    input  [26:0] csr_scrub_start,
    input  [26:0] csr_scrub_end,
    input  [23:0] csr_scrub_interval,
    input  [33:0] map_data_limit,
    input         seq_running,
    output        scrub_init_busy,
    output        scrub_init_done,
    output        scrub_req_valid,
    output        scrub_req_write,
    output [27:0] scrub_req_laddr,
    output [63:0] scrub_req_mask,
    output [ 1:0] scrub_req_src,
    input         scrub_req_ready,
    input         txq_wr_ins_valid,
    input  [27:0] txq_wr_ins_laddr,
    output        scrub_wb_stale,
    input         dp_scrub_wb_done,
    input         txq_scrub_wb_drop
);

  wire       scrub_rd_done;
  wire [7:0] scrub_rd_ce;
  wire [7:0] scrub_rd_ue;

  // Leave the other data-path ports open; the job turns the open inputs into free inputs
  ard_dp u_dp (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_ecc_en      (csr_ecc_en),
      .csr_bl32        (csr_bl32),
      .dp_scrub_rd_done(scrub_rd_done),
      .dp_scrub_rd_ce  (scrub_rd_ce),
      .dp_scrub_rd_ue  (scrub_rd_ue)
  );

  ard_ecc_scrub u_scrub (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_ecc_en        (csr_ecc_en),
      .csr_bl32          (csr_bl32),
      .csr_scrub_en      (csr_scrub_en),
      .csr_scrub_init    (csr_scrub_init),
      .csr_scrub_start   (csr_scrub_start),
      .csr_scrub_end     (csr_scrub_end),
      .csr_scrub_interval(csr_scrub_interval),
      .map_data_limit    (map_data_limit),
      .seq_running       (seq_running),
      .scrub_init_busy   (scrub_init_busy),
      .scrub_init_done   (scrub_init_done),
      .scrub_req_valid   (scrub_req_valid),
      .scrub_req_write   (scrub_req_write),
      .scrub_req_laddr   (scrub_req_laddr),
      .scrub_req_mask    (scrub_req_mask),
      .scrub_req_src     (scrub_req_src),
      .scrub_req_ready   (scrub_req_ready),
      .txq_wr_ins_valid  (txq_wr_ins_valid),
      .txq_wr_ins_laddr  (txq_wr_ins_laddr),
      .scrub_wb_stale    (scrub_wb_stale),
      .dp_scrub_rd_done  (scrub_rd_done),
      .dp_scrub_rd_ce    (scrub_rd_ce),
      .dp_scrub_rd_ue    (scrub_rd_ue),
      .dp_scrub_wb_done  (dp_scrub_wb_done),
      .txq_scrub_wb_drop (txq_scrub_wb_drop)
  );

endmodule
