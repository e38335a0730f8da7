// Token-bucket regulator

module ard_qos_bucket (
    input         clk,
    input         rst_n,
    input  [15:0] csr_rate,
    input  [ 7:0] csr_depth,
    input  [ 1:0] bucket_charge,
    output        bucket_ok
);

  localparam FILL_W = 18;

  reg signed  [FILL_W-1:0] level_q;
  wire signed [FILL_W-1:0] level_fill;
  wire signed [FILL_W-1:0] level_cap;
  wire signed [FILL_W-1:0] level_capped;
  reg signed  [FILL_W-1:0] level_next;

  // Refill and cap
  assign level_fill   = level_q + $signed({2'b00, csr_rate});
  assign level_cap    = $signed({2'b00, csr_depth, 8'h00});
  assign level_capped = (level_fill > level_cap) ? level_cap : level_fill;

  // Charge one token per granted access
  // A read and a write of one port can both be granted on the last token, so
  // the level may dip to one token below zero.
  always @(*) begin
    if (csr_rate == 16'd0) begin
      level_next = level_cap;
    end else begin
      case (bucket_charge)
        2'd1: level_next = level_capped - 18'sd256;
        2'd2: level_next = level_capped - 18'sd512;
        default: level_next = level_capped;
      endcase
    end
  end

  // Register the token check for each possible charge
  // This keeps the regulator off the arbiter path, so a port is offered on
  // the level and settings of the previous edge.
  reg  ok_q;
  reg  ok_next;
  wire capped_low = level_capped[FILL_W-1];

  always @(*) begin
    if (csr_rate == 16'd0) begin
      ok_next = 1'b1;
    end else begin
      case (bucket_charge)
        2'd1: ok_next = !capped_low && (level_capped >= 18'sd512);
        2'd2: ok_next = !capped_low && (level_capped >= 18'sd768);
        default: ok_next = !capped_low && (level_capped >= 18'sd256);
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= {FILL_W{1'b0}};
      ok_q    <= 1'b0;
    end else begin
      level_q <= level_next;
      ok_q    <= ok_next;
    end
  end

  assign bucket_ok = ok_q;

endmodule
