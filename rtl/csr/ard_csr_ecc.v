// ECC and scrub registers

module ard_csr_ecc (
    input             clk,
    input             rst_n,
    // Register access within the ECC group
    input             ecc_wr_en,
    input      [ 2:0] ecc_wr_word,
    input      [31:0] ecc_wr_data,
    input      [ 3:0] ecc_wr_strb,
    input      [ 2:0] ecc_rd_word,
    output reg [31:0] ecc_rd_data,
    // Scrubber settings and state
    output reg        csr_scrub_en,
    output reg [ 3:0] csr_ecc_drain_after,
    output reg        csr_scrub_init,
    output reg [26:0] csr_scrub_start,
    output reg [26:0] csr_scrub_end,
    output reg [23:0] csr_scrub_interval,
    input             scrub_init_busy,
    input             scrub_init_done,
    input             ecc_flush_busy,
    // Decode events from the data path
    input      [ 1:0] dp_err_valid,
    input      [ 1:0] dp_err_ue,
    input      [15:0] dp_err_syndrome,
    input      [28:0] dp_err_beat_addr,
    input      [ 2:0] dp_err_port,
    input      [ 1:0] dp_err_src,
    // Interrupt set pulses
    output            ecc_int_ce,
    output            ecc_int_ue
);

  // Only the ECC part of the register map is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Word index within the group
  localparam [2:0] WORD_CTRL = 3'd0;
  localparam [2:0] WORD_START = 3'd1;
  localparam [2:0] WORD_END = 3'd2;
  localparam [2:0] WORD_RATE = 3'd3;
  localparam [2:0] WORD_ADDR = 3'd4;
  localparam [2:0] WORD_INFO = 3'd5;
  localparam [2:0] WORD_CE = 3'd6;
  localparam [2:0] WORD_UE = 3'd7;

  wire [26:0] wr_bits;
  reg init_done_q;
  wire log_rearm;
  wire cnt_clear;

  wire log_valid;
  wire log_overflow;
  wire [29:0] log_addr;
  wire [7:0] log_syndrome;
  wire log_ue;
  wire [2:0] log_port;
  wire [1:0] log_src;
  wire [31:0] log_ce_count;
  wire [31:0] log_ue_count;

  assign wr_bits = {
    {3{ecc_wr_strb[3]}}, {8{ecc_wr_strb[2]}}, {8{ecc_wr_strb[1]}}, {8{ecc_wr_strb[0]}}
  };

  // Scrub settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_scrub_en       <= 1'b0;
      csr_ecc_drain_after <= ARD_ECC_CTRL_RESET[ARD_ECC_CTRL_DRAIN_AFTER_LSB+:ARD_ECC_CTRL_DRAIN_AFTER_W];
      csr_scrub_start    <= 27'd0;
      csr_scrub_end      <= 27'd0;
      csr_scrub_interval <= ARD_SCRUB_RATE_RESET[ARD_SCRUB_INTERVAL_LSB+:ARD_SCRUB_INTERVAL_W];
    end else if (ecc_wr_en) begin
      case (ecc_wr_word)
        WORD_CTRL: begin
          if (ecc_wr_strb[0]) csr_scrub_en <= ecc_wr_data[ARD_ECC_CTRL_SCRUB_EN];
          if (ecc_wr_strb[1]) begin
            csr_ecc_drain_after <=
                ecc_wr_data[ARD_ECC_CTRL_DRAIN_AFTER_LSB+:ARD_ECC_CTRL_DRAIN_AFTER_W];
          end
        end
        WORD_START: begin
          csr_scrub_start <= (csr_scrub_start & ~wr_bits) | (ecc_wr_data[26:0] & wr_bits);
        end
        WORD_END: begin
          csr_scrub_end <= (csr_scrub_end & ~wr_bits) | (ecc_wr_data[26:0] & wr_bits);
        end
        WORD_RATE: begin
          csr_scrub_interval <= (csr_scrub_interval & ~wr_bits[23:0]) |
              (ecc_wr_data[23:0] & wr_bits[23:0]);
        end
        default: ;
      endcase
    end
  end

  // Command pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_scrub_init <= 1'b0;
    end else begin
      csr_scrub_init <= ecc_wr_en && (ecc_wr_word == WORD_CTRL) && ecc_wr_strb[0] &&
          ecc_wr_data[ARD_ECC_CTRL_INIT_START];
    end
  end

  // Clear the log and the counts at the end of the access phase, so the next transfer reads them
  // cleared. The write fields are registered, so these terms stay short.
  assign cnt_clear = ecc_wr_en && (ecc_wr_word == WORD_CTRL) && ecc_wr_strb[0] &&
      ecc_wr_data[ARD_ECC_CTRL_CNT_CLEAR];
  assign log_rearm = ecc_wr_en && (ecc_wr_word == WORD_INFO) && ecc_wr_strb[3] &&
      ecc_wr_data[ARD_ERR_INFO_VALID];

  // Sticky completion of the last initialization
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (csr_scrub_init) begin
      init_done_q <= 1'b0;
    end else if (scrub_init_done) begin
      init_done_q <= 1'b1;
    end
  end

  // Error log and counters
  ard_ecc_log u_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_err_valid    (dp_err_valid),
      .dp_err_ue       (dp_err_ue),
      .dp_err_syndrome (dp_err_syndrome),
      .dp_err_beat_addr(dp_err_beat_addr),
      .dp_err_port     (dp_err_port),
      .dp_err_src      (dp_err_src),
      .log_rearm       (log_rearm),
      .log_cnt_clear   (cnt_clear),
      .log_valid       (log_valid),
      .log_overflow    (log_overflow),
      .log_addr        (log_addr),
      .log_syndrome    (log_syndrome),
      .log_ue          (log_ue),
      .log_port        (log_port),
      .log_src         (log_src),
      .log_ce_count    (log_ce_count),
      .log_ue_count    (log_ue_count),
      .log_ce_event    (ecc_int_ce),
      .log_ue_event    (ecc_int_ue)
  );

  // Read multiplexer
  always @(*) begin
    case (ecc_rd_word)
      WORD_CTRL: begin
        ecc_rd_data = ({31'd0, csr_scrub_en} << ARD_ECC_CTRL_SCRUB_EN) |
            ({28'd0, csr_ecc_drain_after} << ARD_ECC_CTRL_DRAIN_AFTER_LSB) |
            ({31'd0, scrub_init_busy} << ARD_ECC_CTRL_INIT_BUSY) |
            ({31'd0, init_done_q} << ARD_ECC_CTRL_INIT_DONE) |
            ({31'd0, ecc_flush_busy} << ARD_ECC_CTRL_FLUSH_BUSY);
      end
      WORD_START: ecc_rd_data = {5'd0, csr_scrub_start};
      WORD_END: ecc_rd_data = {5'd0, csr_scrub_end};
      WORD_RATE: ecc_rd_data = {8'd0, csr_scrub_interval};
      WORD_ADDR: ecc_rd_data = {2'd0, log_addr};
      WORD_INFO: begin
        ecc_rd_data = ({24'd0, log_syndrome} << ARD_ERR_INFO_SYNDROME_LSB) |
            ({31'd0, log_ue} << ARD_ERR_INFO_UE) |
            ({30'd0, log_src} << ARD_ERR_INFO_SOURCE_LSB) |
            ({29'd0, log_port} << ARD_ERR_INFO_PORT_LSB) |
            ({31'd0, log_overflow} << ARD_ERR_INFO_OVERFLOW) |
            ({31'd0, log_valid} << ARD_ERR_INFO_VALID);
      end
      WORD_CE: ecc_rd_data = log_ce_count;
      WORD_UE: ecc_rd_data = log_ue_count;
      default: ecc_rd_data = 32'd0;
    endcase
  end

endmodule
