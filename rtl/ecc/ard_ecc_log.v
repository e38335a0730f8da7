// ECC error log

module ard_ecc_log (
    input             clk,
    input             rst_n,
    // Decode events of one beat, one per 64-bit word
    input      [ 1:0] dp_err_valid,
    input      [ 1:0] dp_err_ue,
    input      [15:0] dp_err_syndrome,
    input      [28:0] dp_err_beat_addr,
    input      [ 2:0] dp_err_port,
    input      [ 1:0] dp_err_src,
    // Software controls
    input             log_rearm,
    input             log_cnt_clear,
    // First error and counts
    output reg        log_valid,
    output reg        log_overflow,
    output reg [29:0] log_addr,
    output reg [ 7:0] log_syndrome,
    output reg        log_ue,
    output reg [ 2:0] log_port,
    output reg [ 1:0] log_src,
    output reg [31:0] log_ce_count,
    output reg [31:0] log_ue_count,
    // Interrupt set pulses
    output reg        log_ce_event,
    output reg        log_ue_event
);

  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  wire [1:0] err_ce;
  wire [1:0] err_count_ce;
  wire [1:0] err_count_ue;
  wire err_any;
  wire err_pick_word;
  wire err_second;

  // Split the events by type
  assign err_ce = dp_err_valid & ~dp_err_ue;
  assign err_count_ce = {1'b0, err_ce[0]} + {1'b0, err_ce[1]};
  assign err_count_ue = {1'b0, dp_err_valid[0] && dp_err_ue[0]} + {1'b0, dp_err_valid[1] && dp_err_ue[1]};
  assign err_any = |dp_err_valid;

  // The lower word of a beat is logged first
  assign err_pick_word = !dp_err_valid[0];
  assign err_second = &dp_err_valid;

  // Capture the first error, flag every later one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid    <= 1'b0;
      log_overflow <= 1'b0;
      log_addr     <= 30'd0;
      log_syndrome <= 8'd0;
      log_ue       <= 1'b0;
      log_port     <= 3'd0;
      log_src      <= 2'd0;
    end else if (err_any) begin
      // A rearm in the same cycle makes room for this error
      if (!log_valid || log_rearm) begin
        log_valid    <= 1'b1;
        log_overflow <= err_second;
        log_addr     <= {dp_err_beat_addr, err_pick_word};
        log_syndrome <= dp_err_syndrome[err_pick_word*8+:8];
        log_ue       <= dp_err_ue[err_pick_word];
        log_port     <= dp_err_port;
        log_src      <= dp_err_src;
      end else begin
        log_overflow <= 1'b1;
      end
    end else if (log_rearm) begin
      log_valid    <= 1'b0;
      log_overflow <= 1'b0;
    end
  end

  // Count both types, holding at the maximum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_ce_count <= 32'd0;
      log_ue_count <= 32'd0;
    end else if (log_cnt_clear) begin
      log_ce_count <= 32'd0;
      log_ue_count <= 32'd0;
    end else begin
      if (&log_ce_count[31:1] && (err_count_ce != 2'd0)) begin
        log_ce_count <= COUNT_MAX;
      end else begin
        log_ce_count <= log_ce_count + {30'd0, err_count_ce};
      end
      if (&log_ue_count[31:1] && (err_count_ue != 2'd0)) begin
        log_ue_count <= COUNT_MAX;
      end else begin
        log_ue_count <= log_ue_count + {30'd0, err_count_ue};
      end
    end
  end

  // Interrupt pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_ce_event <= 1'b0;
      log_ue_event <= 1'b0;
    end else begin
      log_ce_event <= |err_ce;
      log_ue_event <= |(dp_err_valid & dp_err_ue);
    end
  end

endmodule
