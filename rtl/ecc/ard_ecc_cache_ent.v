// ECC line of each queue entry

module ard_ecc_cache_ent (
    clk,
    rst_n,
    csr_ecc_en,
    ent_grant,
    ent_wr,
    ent_idx,
    ent_line,
    ent_ofs,
    ent_rt,
    ent_laddr,
    ent_port,
    bnk_col_issue_valid,
    bnk_col_issue_wr,
    bnk_col_issue_idx,
    bnk_wr_issue_valid,
    bnk_wr_issue_wbl,
    col_wsrc,
    dp_wchk_valid,
    dp_wchk_last,
    rdi_valid,
    rdi_pinned,
    rdi_rt,
    rdi_line,
    rdi_ofs,
    rdi_laddr,
    rdi_port,
    wri_ecc_wb,
    wri_buf,
    wrq_empty,
    wrq_head_line,
    wrq_head_ofs,
    wchk_pop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = ARD_ECC_LINE_W;
  localparam OFS_W = ARD_ECC_OFS_W;
  localparam IDX_W = ARD_ECC_REQ_IDX_W;
  localparam WB_W = ARD_ECC_WB_W;
  localparam WRQ_N = ARD_ECC_WRQ_N;
  localparam WRQ_W = ARD_ECC_WRQ_W;

  input clk;
  input rst_n;
  input csr_ecc_en;

  // Line granted to an entry
  input ent_grant;
  input ent_wr;
  input [IDX_W-1:0] ent_idx;
  input [LINE_W-1:0] ent_line;
  input [OFS_W-1:0] ent_ofs;
  input ent_rt;
  input [ARD_LADDR_W-1:0] ent_laddr;
  input [ARD_PORT_W-1:0] ent_port;

  // Column issue
  input bnk_col_issue_valid;
  input bnk_col_issue_wr;
  input [ARD_RQ_W-1:0] bnk_col_issue_idx;
  input bnk_wr_issue_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the write-back buffer index is carried in the line field of an ECC write-back.
  input [ARD_WBL_W-1:0] bnk_wr_issue_wbl;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ARD_WSRC_W-1:0] col_wsrc;
  input dp_wchk_valid;
  input dp_wchk_last;

  // Issued read
  output rdi_valid;
  output rdi_pinned;
  output rdi_rt;
  output [LINE_W-1:0] rdi_line;
  output [OFS_W-1:0] rdi_ofs;
  output [ARD_LADDR_W-1:0] rdi_laddr;
  output [ARD_PORT_W-1:0] rdi_port;

  // Issued write and its check bytes
  output wri_ecc_wb;
  output [WB_W-1:0] wri_buf;
  output wrq_empty;
  output [LINE_W-1:0] wrq_head_line;
  output [OFS_W-1:0] wrq_head_ofs;
  output wchk_pop;

  // Entry tables
  reg [LINE_W-1:0] rq_line_q[0:ARD_RQ_N-1];
  reg [OFS_W-1:0] rq_ofs_q[0:ARD_RQ_N-1];
  reg [ARD_LADDR_W-1:0] rq_laddr_q[0:ARD_RQ_N-1];
  reg [ARD_PORT_W-1:0] rq_port_q[0:ARD_RQ_N-1];
  reg [ARD_RQ_N-1:0] rq_pin_q;
  reg [ARD_RQ_N-1:0] rq_rt_q;
  reg [LINE_W-1:0] wq_line_q[0:ARD_WQ_N-1];
  reg [OFS_W-1:0] wq_ofs_q[0:ARD_WQ_N-1];
  /* verilator lint_off UNUSEDSIGNAL */
  // Grants are kept for the bound checker only.
  reg [ARD_WQ_N-1:0] wq_gnt_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Issued writes waiting for their check bytes
  reg [LINE_W-1:0] wrq_line_q[0:WRQ_N-1];
  reg [OFS_W-1:0] wrq_ofs_q[0:WRQ_N-1];
  reg [WRQ_W:0] wrq_wr_ptr_q;
  reg [WRQ_W:0] wrq_rd_ptr_q;

  // Write issue, one cycle behind the slot
  wire wri_valid;
  reg wri_valid_q;
  reg [WB_W-1:0] wri_buf_q;
  reg [ARD_WSRC_W-1:0] wri_src_q;

  integer i;

  // Decode issue events
  assign rdi_valid = csr_ecc_en && bnk_col_issue_valid && !bnk_col_issue_wr;
  assign rdi_pinned = rq_pin_q[bnk_col_issue_idx];
  assign rdi_rt = rq_rt_q[bnk_col_issue_idx];
  assign rdi_line = rq_line_q[bnk_col_issue_idx];
  assign rdi_ofs = rq_ofs_q[bnk_col_issue_idx];
  assign rdi_laddr = rq_laddr_q[bnk_col_issue_idx];
  assign rdi_port = rq_port_q[bnk_col_issue_idx];

  assign wri_valid = csr_ecc_en && bnk_col_issue_valid && bnk_col_issue_wr && wri_valid_q;
  assign wri_ecc_wb = wri_valid && (wri_src_q == ARD_WSRC_ECCWB);
  assign wri_buf = wri_buf_q;

  assign wrq_empty = (wrq_wr_ptr_q == wrq_rd_ptr_q);
  assign wrq_head_line = wrq_line_q[wrq_rd_ptr_q[WRQ_W-1:0]];
  assign wrq_head_ofs = wrq_ofs_q[wrq_rd_ptr_q[WRQ_W-1:0]];
  assign wchk_pop = csr_ecc_en && dp_wchk_valid && dp_wchk_last && !wrq_empty;

  // Keep each entry's line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_pin_q <= {ARD_RQ_N{1'b0}};
      rq_rt_q <= {ARD_RQ_N{1'b0}};
      wq_gnt_q <= {ARD_WQ_N{1'b0}};
      for (i = 0; i < ARD_RQ_N; i = i + 1) begin
        rq_line_q[i] <= {LINE_W{1'b0}};
        rq_ofs_q[i] <= {OFS_W{1'b0}};
        rq_laddr_q[i] <= {ARD_LADDR_W{1'b0}};
        rq_port_q[i] <= {ARD_PORT_W{1'b0}};
      end
      for (i = 0; i < ARD_WQ_N; i = i + 1) begin
        wq_line_q[i] <= {LINE_W{1'b0}};
        wq_ofs_q[i] <= {OFS_W{1'b0}};
      end
    end else if (!csr_ecc_en) begin
      rq_pin_q <= {ARD_RQ_N{1'b0}};
      wq_gnt_q <= {ARD_WQ_N{1'b0}};
    end else begin
      if (rdi_valid) begin
        rq_pin_q[bnk_col_issue_idx] <= 1'b0;
      end
      if (wri_valid && !wri_ecc_wb) begin
        wq_gnt_q[bnk_col_issue_idx[ARD_WQ_W-1:0]] <= 1'b0;
      end
      if (ent_grant && !ent_wr) begin
        rq_pin_q[ent_idx] <= 1'b1;
        rq_rt_q[ent_idx] <= ent_rt;
        rq_line_q[ent_idx] <= ent_line;
        rq_ofs_q[ent_idx] <= ent_ofs;
        rq_laddr_q[ent_idx] <= ent_laddr;
        rq_port_q[ent_idx] <= ent_port;
      end
      if (ent_grant && ent_wr) begin
        wq_gnt_q[ent_idx[ARD_WQ_W-1:0]] <= 1'b1;
        wq_line_q[ent_idx[ARD_WQ_W-1:0]] <= ent_line;
        wq_ofs_q[ent_idx[ARD_WQ_W-1:0]] <= ent_ofs;
      end
    end
  end

  // Register the write issue beside its entry index
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wri_valid_q <= 1'b0;
      wri_buf_q <= {WB_W{1'b0}};
      wri_src_q <= {ARD_WSRC_W{1'b0}};
    end else begin
      wri_valid_q <= bnk_wr_issue_valid;
      wri_buf_q <= bnk_wr_issue_wbl[WB_W-1:0];
      wri_src_q <= col_wsrc;
    end
  end

  // Queue issued writes for their check bytes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrq_wr_ptr_q <= {(WRQ_W + 1) {1'b0}};
      wrq_rd_ptr_q <= {(WRQ_W + 1) {1'b0}};
    end else if (!csr_ecc_en) begin
      wrq_wr_ptr_q <= {(WRQ_W + 1) {1'b0}};
      wrq_rd_ptr_q <= {(WRQ_W + 1) {1'b0}};
    end else begin
      if (wri_valid && !wri_ecc_wb) begin
        wrq_wr_ptr_q <= wrq_wr_ptr_q + 1'b1;
      end
      if (wchk_pop) begin
        wrq_rd_ptr_q <= wrq_rd_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wri_valid && !wri_ecc_wb) begin
      wrq_line_q[wrq_wr_ptr_q[WRQ_W-1:0]] <= wq_line_q[bnk_col_issue_idx[ARD_WQ_W-1:0]];
      wrq_ofs_q[wrq_wr_ptr_q[WRQ_W-1:0]] <= wq_ofs_q[bnk_col_issue_idx[ARD_WQ_W-1:0]];
    end
  end

endmodule
