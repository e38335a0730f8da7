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

  localparam signed [FILL_W-1:0] TOKEN = 18'sd256;

  reg signed  [FILL_W-1:0] level_q;
  wire signed [FILL_W-1:0] rate = $signed({2'b00, csr_rate});
  wire signed [FILL_W-1:0] level_cap = $signed({2'b00, csr_depth, 8'h00});

  // Refill, with each charge taken off in its own adder so that no sum waits on another. The
  // refill passes the cap exactly when the level is above the cap less the rate.
  wire signed [FILL_W-1:0] fill = level_q + rate;
  wire signed [FILL_W-1:0] fill_less1 = level_q + (rate - TOKEN);
  wire signed [FILL_W-1:0] fill_less2 = level_q + (rate - 2 * TOKEN);
  wire signed [FILL_W-1:0] fill_less3 = level_q + (rate - 3 * TOKEN);
  wire capped = level_q > (level_cap - rate);

  // Charge one token per granted access
  // A read and a write of one port can both be granted on the last token, so
  // the level may dip to one token below zero.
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
        2'd1: ok_next = capped ? (csr_depth >= 8'd2) : !fill_less2[FILL_W-1];
        2'd2: ok_next = capped ? (csr_depth >= 8'd3) : !fill_less3[FILL_W-1];
        default: ok_next = capped ? (csr_depth >= 8'd1) : !fill_less1[FILL_W-1];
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
