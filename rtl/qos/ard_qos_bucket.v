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

  // Decode the charge into one-hot selects
  // The selects pick among separate sums with plain gates, so that synthesis does not fold the three
  // sums into one adder behind the late grant.
  wire charge_none = (bucket_charge != 2'd1) && (bucket_charge != 2'd2);
  wire charge_one = (bucket_charge == 2'd1);
  wire charge_two = (bucket_charge == 2'd2);

  // Charge one token per granted access
  wire signed [FILL_W-1:0] level_none = capped ? level_cap : fill;
  wire signed [FILL_W-1:0] level_one = capped ? level_cap - TOKEN : fill_less1;
  wire signed [FILL_W-1:0] level_two = capped ? level_cap - 2 * TOKEN : fill_less2;
  wire signed [FILL_W-1:0] level_next = (csr_rate == 16'd0) ? level_cap :
      (({FILL_W{charge_none}} & level_none) | ({FILL_W{charge_one}} & level_one) |
       ({FILL_W{charge_two}} & level_two));

  // Look one refill ahead: the port is offered next cycle only if, after this cycle's charge and
  // the next refill, two tokens are left. Each threshold has its own adder off the level.
  wire signed [FILL_W-1:0] ahead_less2 = level_q + (rate2 - 2 * TOKEN);
  wire signed [FILL_W-1:0] ahead_less3 = level_q + (rate2 - 3 * TOKEN);
  wire signed [FILL_W-1:0] ahead_less4 = level_q + (rate2 - 4 * TOKEN);
  wire signed [FILL_W-1:0] cap_less2 = level_cap + (rate - 2 * TOKEN);
  wire signed [FILL_W-1:0] cap_less3 = level_cap + (rate - 3 * TOKEN);
  wire signed [FILL_W-1:0] cap_less4 = level_cap + (rate - 4 * TOKEN);

  // Register the token check for each possible charge
  // The check is chosen after the register, so the grant reaches only the charge flops and the
  // level select. A port is still offered on the level and settings of the previous edge.
  reg [2:0] ok_q;
  reg [2:0] charge_q;
  genvar gcharge;

  generate
    for (gcharge = 0; gcharge < 3; gcharge = gcharge + 1) begin : g_ok
      reg ok_next;
      always @(*) begin
        if (csr_rate == 16'd0) begin
          ok_next = 1'b1;
        end else begin
          case (gcharge)
            1: ok_next = capped ? !cap_less3[FILL_W-1] : !ahead_less3[FILL_W-1];
            2: ok_next = capped ? !cap_less4[FILL_W-1] : !ahead_less4[FILL_W-1];
            default: ok_next = capped ? !cap_less2[FILL_W-1] : !ahead_less2[FILL_W-1];
          endcase
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ok_q[gcharge] <= 1'b0;
        end else begin
          ok_q[gcharge] <= ok_next;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q  <= {FILL_W{1'b0}};
      charge_q <= 3'b001;
    end else begin
      level_q  <= level_next;
      charge_q <= {charge_two, charge_one, charge_none};
    end
  end

  assign bucket_ok = |(ok_q & charge_q);

endmodule
