// Background scrubber and memory initializer

module ard_ecc_scrub (
    input             clk,
    input             rst_n,
    // Settings
    input             csr_ecc_en,
    input             csr_bl32,
    input             csr_scrub_en,
    input             csr_scrub_init,
    input      [26:0] csr_scrub_start,
    input      [26:0] csr_scrub_end,
    input      [23:0] csr_scrub_interval,
    // Only the access-line bits of the limit are used
    /* verilator lint_off UNUSEDSIGNAL */
    input      [33:0] map_data_limit,
    /* verilator lint_on UNUSEDSIGNAL */
    input             seq_running,
    output reg        scrub_init_busy,
    output reg        scrub_init_done,
    // Internal request toward the insert arbiter
    output reg        scrub_req_valid,
    output reg        scrub_req_write,
    output reg [27:0] scrub_req_laddr,
    output reg [63:0] scrub_req_mask,
    output reg [ 1:0] scrub_req_src,
    input             scrub_req_ready,
    // Writes inserted while a scrub read is outstanding
    input             txq_wr_ins_valid,
    input      [27:0] txq_wr_ins_laddr,
    output reg        scrub_wb_stale,
    // Decode result of the scrub read, and the end of its write-back
    input             dp_scrub_rd_done,
    input      [ 7:0] dp_scrub_rd_ce,
    input      [ 7:0] dp_scrub_rd_ue,
    input             dp_scrub_wb_done,
    input             txq_scrub_wb_drop
);

  // Only the write source codes of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_RD_REQ = 3'd1;
  localparam [STATE_W-1:0] ST_RD_WAIT = 3'd2;
  localparam [STATE_W-1:0] ST_WB_REQ = 3'd3;
  localparam [STATE_W-1:0] ST_WB_WAIT = 3'd4;
  localparam [STATE_W-1:0] ST_INIT = 3'd5;

  localparam END_W = ARD_LADDR_W + 1;
  localparam WORDS = 8;

  reg [STATE_W-1:0] scrub_state_q;
  reg [ARD_LADDR_W-1:0] scrub_laddr_q;
  reg [END_W-1:0] scrub_end_q;
  reg [ARD_LADDR_W-1:0] scrub_first_q;
  reg [23:0] scrub_wait_q;
  reg scrub_init_pending_q;
  reg scrub_en_q;
  reg [WORDS-1:0] scrub_fix_q;

  wire [END_W-1:0] scrub_next;
  wire scrub_wrap;
  wire scrub_empty;
  wire scrub_req_take;
  wire scrub_snoop_hit;
  wire [WORDS-1:0] scrub_fix_all;
  wire [WORDS-1:0] scrub_fix;
  wire [ARD_MASK_W-1:0] scrub_fix_bytes;

  genvar word_idx;

  // Range in access lines, an end of zero meaning the data limit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_end_q   <= {END_W{1'b0}};
      scrub_first_q <= {ARD_LADDR_W{1'b0}};
    end else begin
      scrub_end_q <= (csr_scrub_end == 27'd0) ? map_data_limit[33:5] : {1'b0, csr_scrub_end, 1'b0};
      scrub_first_q <= {csr_scrub_start, 1'b0};
    end
  end

  // Step to the next access
  assign scrub_next = {1'b0, scrub_laddr_q} + (csr_bl32 ? 29'd2 : 29'd1);
  assign scrub_wrap = (scrub_next >= scrub_end_q);
  assign scrub_empty = ({1'b0, scrub_first_q} >= scrub_end_q);
  assign scrub_req_take = scrub_req_valid && scrub_req_ready;

  // Words to write back: corrected and not uncorrectable. One word of a fully corrected access is
  // left to the next pass, so the write-back is always a masked write that ard_dp can still turn
  // into a write of no bytes when a newer write reaches the line after this request.
  assign scrub_fix_all = dp_scrub_rd_ce & ~dp_scrub_rd_ue;
  assign scrub_fix = (csr_bl32 ? &scrub_fix_all : &scrub_fix_all[3:0]) ?
      (scrub_fix_all & (csr_bl32 ? 8'h7F : 8'hF7)) : scrub_fix_all;

  generate
    for (word_idx = 0; word_idx < WORDS; word_idx = word_idx + 1) begin : g_fix
      assign scrub_fix_bytes[word_idx*8+:8] = {8{scrub_fix_q[word_idx]}};
    end
  endgenerate

  // Watch for writes to the line since the scrub read was inserted
  assign scrub_snoop_hit = txq_wr_ins_valid && (txq_wr_ins_laddr[ARD_LADDR_W-1:1] ==
                                                scrub_laddr_q[ARD_LADDR_W-1:1]) &&
      (csr_bl32 || (txq_wr_ins_laddr[0] == scrub_laddr_q[0]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wb_stale <= 1'b0;
    end else if (scrub_state_q == ST_RD_REQ) begin
      scrub_wb_stale <= scrub_snoop_hit;
    end else if (scrub_snoop_hit) begin
      scrub_wb_stale <= 1'b1;
    end
  end

  // Interval between line reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q <= 24'd0;
    end else if (scrub_req_take && !scrub_req_write) begin
      scrub_wait_q <= csr_scrub_interval;
    end else if (scrub_wait_q != 24'd0) begin
      scrub_wait_q <= scrub_wait_q - 1'b1;
    end
  end

  // Walk and request sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state_q        <= ST_IDLE;
      scrub_laddr_q        <= {ARD_LADDR_W{1'b0}};
      scrub_init_pending_q <= 1'b0;
      scrub_init_busy      <= 1'b0;
      scrub_init_done      <= 1'b0;
      scrub_en_q           <= 1'b0;
      scrub_fix_q          <= {WORDS{1'b0}};
      scrub_req_valid      <= 1'b0;
      scrub_req_write      <= 1'b0;
      scrub_req_src        <= ARD_WSRC_ZERO;
    end else begin
      scrub_init_done <= 1'b0;
      scrub_en_q      <= csr_scrub_en;
      if (csr_scrub_init) begin
        scrub_init_pending_q <= 1'b1;
        scrub_init_busy      <= 1'b1;
      end

      case (scrub_state_q)
        ST_IDLE: begin
          if (scrub_init_pending_q) begin
            scrub_init_pending_q <= 1'b0;
            scrub_laddr_q        <= scrub_first_q;
            if (scrub_empty || !csr_ecc_en) begin
              scrub_init_busy <= 1'b0;
              scrub_init_done <= 1'b1;
            end else begin
              scrub_state_q <= ST_INIT;
            end
          end else if (csr_scrub_en && !scrub_en_q) begin
            // Restart the walk from the first line on every enable
            scrub_laddr_q <= scrub_first_q;
          end else if (csr_scrub_en && csr_ecc_en && seq_running && !scrub_empty &&
                       (scrub_wait_q == 24'd0)) begin
            scrub_state_q   <= ST_RD_REQ;
            scrub_req_valid <= 1'b1;
            scrub_req_write <= 1'b0;
          end
        end

        ST_RD_REQ: begin
          if (scrub_req_ready) begin
            scrub_req_valid <= 1'b0;
            scrub_state_q   <= ST_RD_WAIT;
          end
        end

        ST_RD_WAIT: begin
          if (dp_scrub_rd_done) begin
            scrub_fix_q <= scrub_fix;
            if (scrub_fix != {WORDS{1'b0}}) begin
              scrub_state_q <= ST_WB_REQ;
            end else begin
              scrub_state_q <= ST_IDLE;
              scrub_laddr_q <= scrub_wrap ? scrub_first_q : scrub_next[ARD_LADDR_W-1:0];
            end
          end
        end

        ST_WB_REQ: begin
          // Drop the write-back when a newer write reached the line or traffic stops
          if (!scrub_req_valid) begin
            if (scrub_wb_stale || scrub_snoop_hit || !seq_running) begin
              scrub_state_q <= ST_IDLE;
              scrub_laddr_q <= scrub_wrap ? scrub_first_q : scrub_next[ARD_LADDR_W-1:0];
            end else begin
              scrub_req_valid <= 1'b1;
              scrub_req_write <= 1'b1;
              scrub_req_src   <= ARD_WSRC_SCRUB;
            end
          end else if (scrub_req_ready) begin
            scrub_req_valid <= 1'b0;
            scrub_state_q   <= ST_WB_WAIT;
          end
        end

        ST_WB_WAIT: begin
          if (dp_scrub_wb_done || txq_scrub_wb_drop) begin
            scrub_state_q <= ST_IDLE;
            scrub_laddr_q <= scrub_wrap ? scrub_first_q : scrub_next[ARD_LADDR_W-1:0];
          end
        end

        ST_INIT: begin
          scrub_req_valid <= seq_running || (scrub_req_valid && !scrub_req_ready);
          scrub_req_write <= 1'b1;
          scrub_req_src   <= ARD_WSRC_ZERO;
          if (scrub_req_take) begin
            scrub_laddr_q <= scrub_next[ARD_LADDR_W-1:0];
            if (scrub_wrap) begin
              scrub_req_valid <= 1'b0;
              scrub_state_q   <= ST_IDLE;
              scrub_init_busy <= scrub_init_pending_q || csr_scrub_init;
              scrub_init_done <= 1'b1;
            end
          end
        end

        default: scrub_state_q <= ST_IDLE;
      endcase
    end
  end

  // Request payload
  always @(*) begin
    scrub_req_laddr = scrub_laddr_q;
    scrub_req_mask  = (scrub_state_q == ST_INIT) ? {ARD_MASK_W{1'b1}} : scrub_fix_bytes;
  end

endmodule
