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

  localparam signed [FILL_W-1:0] TOKEN = 18'sd256;

  reg signed  [FILL_W-1:0] level_q;
  wire signed [FILL_W-1:0] rate = $signed({2'b00, csr_rate});
  wire signed [FILL_W-1:0] rate2 = $signed({1'b0, csr_rate, 1'b0});

  // A read and a write of the port can both be granted while bucket_ok is high, so the bucket
  // holds at least two tokens and offers the port only while two are left.
  wire [7:0] depth_eff = (csr_depth < DEPTH_MIN) ? DEPTH_MIN : csr_depth;
  wire signed [FILL_W-1:0] level_cap = $signed({2'b00, depth_eff, 8'h00});

  // Refill, with each charge taken off in its own adder so that no sum waits on another. The
  // refill passes the cap exactly when the level is above the cap less the rate.
  wire signed [FILL_W-1:0] fill = level_q + rate;
  wire signed [FILL_W-1:0] fill_less1 = level_q + (rate - TOKEN);
  wire signed [FILL_W-1:0] fill_less2 = level_q + (rate - 2 * TOKEN);
  wire capped = level_q > (level_cap - rate);

  // Charge one token per granted access
  reg signed [FILL_W-1:0] level_next;
  always @(*) begin
    if (csr_rate == 16'd0) begin
      level_next = level_cap;
    end else begin
      case (bucket_charge)
        2'd1: level_next = capped ? level_cap - TOKEN : fill_less1;
        2'd2: level_next = capped ? level_cap - 2 * TOKEN : fill_less2;
        default: level_next = capped ? level_cap : fill;
      endcase
    end
  end

  // Look one refill ahead: the port is offered next cycle only if, after this cycle's charge and
  // the next refill, two tokens are left. Each threshold has its own adder off the level.
  wire signed [FILL_W-1:0] ahead_less2 = level_q + (rate2 - 2 * TOKEN);
  wire signed [FILL_W-1:0] ahead_less3 = level_q + (rate2 - 3 * TOKEN);
  wire signed [FILL_W-1:0] ahead_less4 = level_q + (rate2 - 4 * TOKEN);
  wire signed [FILL_W-1:0] cap_less2 = level_cap + (rate - 2 * TOKEN);
  wire signed [FILL_W-1:0] cap_less3 = level_cap + (rate - 3 * TOKEN);
  wire signed [FILL_W-1:0] cap_less4 = level_cap + (rate - 4 * TOKEN);

  // Register the token check for each possible charge
  // This keeps the regulator off the arbiter path, so a port is offered on
  // the level and settings of the previous edge.
  reg ok_q;
  reg ok_next;
  always @(*) begin
    if (csr_rate == 16'd0) begin
      ok_next = 1'b1;
    end else begin
      case (bucket_charge)
        2'd1: ok_next = capped ? !cap_less3[FILL_W-1] : !ahead_less3[FILL_W-1];
        2'd2: ok_next = capped ? !cap_less4[FILL_W-1] : !ahead_less4[FILL_W-1];
        default: ok_next = capped ? !cap_less2[FILL_W-1] : !ahead_less2[FILL_W-1];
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
