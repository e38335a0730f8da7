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
  localparam [7:0] DEPTH_MIN = 8'd2;

  reg signed  [FILL_W-1:0] level_q;
  wire signed [FILL_W-1:0] level_fill;
  wire signed [FILL_W-1:0] level_cap;
  wire signed [FILL_W-1:0] level_capped;
  reg signed  [FILL_W-1:0] level_next;

  // Refill and cap. A read and a write of the port can both be granted while bucket_ok is high, so
  // the bucket holds at least two tokens and offers the port only while two are left.
  wire        [       7:0] depth_eff = (csr_depth < DEPTH_MIN) ? DEPTH_MIN : csr_depth;

  assign level_fill   = level_q + $signed({2'b00, csr_rate});
  assign level_cap    = $signed({2'b00, depth_eff, 8'h00});
  assign level_capped = (level_fill > level_cap) ? level_cap : level_fill;

  // Charge one token per granted access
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

  // Register the check for each possible charge that the next cycle, after its own refill, still
  // holds two tokens. This keeps the regulator off the arbiter path, so a port is offered on the
  // level and settings of the previous edge. The refill after next is formed from twice the rate,
  // in parallel with the first one, so no two adds follow each other.
  reg  ok_q;
  reg  ok_next;
  wire signed [FILL_W-1:0] ahead_fill = level_q + $signed({1'b0, csr_rate, 1'b0});
  wire signed [FILL_W-1:0] ahead_cap = level_cap + $signed({2'b00, csr_rate});
  wire signed [FILL_W-1:0] ahead = (level_fill > level_cap) ? ahead_cap : ahead_fill;

  always @(*) begin
    if (csr_rate == 16'd0) begin
      ok_next = 1'b1;
    end else begin
      case (bucket_charge)
        2'd1: ok_next = (ahead >= 18'sd768);
        2'd2: ok_next = (ahead >= 18'sd1024);
        default: ok_next = (ahead >= 18'sd512);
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
