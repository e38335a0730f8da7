// ECC lookup answer and its queue-side reader for an equivalence job

module eqv_look_txq (
    input         clk,
    input         rst_n,
    output        s1_wr,
    output [ 5:0] s1_idx,
    output [27:0] s1_laddr,
    output        s1_rt,
    output [ 2:0] s1_port,
    output [24:0] s1_tag,
    output [ 5:0] s2_ofs,
    output [ 3:0] wb_line,
    output        wb_buf,
    output        op_pin,
    output        op_alloc,
    output        op_wb,
    output        op_inval,
    output        op_fill,
    output [ 3:0] op_line,
    output        rsp_ok,
    output        ecc_wb_drain,
    output [63:0] rq_ecc_ok_d,
    output [63:0] rq_ecc_wait,
    output [63:0] rq_fill_due,
    output [31:0] wq_ecc_ok_d,
    output [31:0] wq_ecc_wait,
    output        txq_ecc_req_valid,
    output        txq_ecc_req_wr,
    output [ 5:0] txq_ecc_req_idx,
    output [27:0] txq_ecc_req_laddr,
    output        txq_ecc_req_rt,
    output [ 2:0] txq_ecc_req_port
);

  // Keep the answer inside, where only the queue side reads it
  wire       ecc_rsp_valid;
  wire       ecc_rsp_wr;
  wire [5:0] ecc_rsp_idx;
  wire       ecc_rsp_ok;
  wire       ecc_rsp_ready;
  wire [3:0] ecc_rsp_line;

  // Leave the other inputs open; the job turns them into free inputs
  ard_ecc_cache_look u_look (
      .clk          (clk),
      .rst_n        (rst_n),
      .s1_wr        (s1_wr),
      .s1_idx       (s1_idx),
      .s1_laddr     (s1_laddr),
      .s1_rt        (s1_rt),
      .s1_port      (s1_port),
      .s1_tag       (s1_tag),
      .s2_ofs       (s2_ofs),
      .wb_line      (wb_line),
      .wb_buf       (wb_buf),
      .op_pin       (op_pin),
      .op_alloc     (op_alloc),
      .op_wb        (op_wb),
      .op_inval     (op_inval),
      .op_fill      (op_fill),
      .op_line      (op_line),
      .rsp_ok       (rsp_ok),
      .ecc_rsp_valid(ecc_rsp_valid),
      .ecc_rsp_wr   (ecc_rsp_wr),
      .ecc_rsp_idx  (ecc_rsp_idx),
      .ecc_rsp_ok   (ecc_rsp_ok),
      .ecc_rsp_ready(ecc_rsp_ready),
      .ecc_rsp_line (ecc_rsp_line),
      .ecc_wb_drain (ecc_wb_drain)
  );

  ard_txq_ecc u_txq_ecc (
      .clk              (clk),
      .rst_n            (rst_n),
      .ecc_rsp_valid    (ecc_rsp_valid),
      .ecc_rsp_wr       (ecc_rsp_wr),
      .ecc_rsp_idx      (ecc_rsp_idx),
      .ecc_rsp_ok       (ecc_rsp_ok),
      .ecc_rsp_ready    (ecc_rsp_ready),
      .ecc_rsp_line     (ecc_rsp_line),
      .rq_ecc_ok_d      (rq_ecc_ok_d),
      .rq_ecc_wait      (rq_ecc_wait),
      .rq_fill_due      (rq_fill_due),
      .wq_ecc_ok_d      (wq_ecc_ok_d),
      .wq_ecc_wait      (wq_ecc_wait),
      .txq_ecc_req_valid(txq_ecc_req_valid),
      .txq_ecc_req_wr   (txq_ecc_req_wr),
      .txq_ecc_req_idx  (txq_ecc_req_idx),
      .txq_ecc_req_laddr(txq_ecc_req_laddr),
      .txq_ecc_req_rt   (txq_ecc_req_rt),
      .txq_ecc_req_port (txq_ecc_req_port)
  );

endmodule
