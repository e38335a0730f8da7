// Class-priority round-robin arbiter with aging

module ard_qos_arb (
    input                clk,
    input                rst_n,
    input      [    7:0] arb_req,
    input      [    7:0] arb_wait,
    input                arb_age_ok,
    input                arb_take,
    input      [8*2-1:0] csr_qos_class,
    input      [   11:0] csr_age_limit,
    output reg [    7:0] arb_grant
);

  // Only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WAIT_W = 12;

  reg     [ARD_PORT_W-1:0] rt_next_q;
  reg     [ARD_PORT_W-1:0] ll_next_q;
  reg     [ARD_PORT_W-1:0] be_next_q;
  reg     [ARD_PORT_W-1:0] aged_next_q;
  reg                      aged_turn_q;
  wire    [ ARD_NPORT-1:0] aged_q;
  reg     [ ARD_NPORT-1:0] rt_req;
  reg     [ ARD_NPORT-1:0] ll_req;
  reg     [ ARD_NPORT-1:0] be_req;
  wire    [ ARD_NPORT-1:0] aged_req;
  wire                     use_aged;
  reg     [ARD_PORT_W-1:0] grant_idx;

  integer                  port;
  genvar gport;

  `include "ard_rr_pick.vh"

  // Split requests by class
  always @(*) begin
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      rt_req[port] = arb_req[port] && (csr_qos_class[port*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_RT);
      ll_req[port] = arb_req[port] && (csr_qos_class[port*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_LL);
      be_req[port] = arb_req[port] && !rt_req[port] && !ll_req[port];
    end
  end

  // Give an aged turn when an aged port is offered and the last take was not one
  // The turn also waits for the owner's go-ahead, so that a take that only a reserve allows is a class
  // turn and cannot move an aged port that is not offered back in the rotation.
  assign aged_req = arb_req & aged_q & {ARD_NPORT{arb_age_ok}};
  assign use_aged = |aged_req && !aged_turn_q;

  // Pick by class and among the aged side by side, then let the late take signal gate the grant
  reg [ARD_NPORT-1:0] class_pick;
  reg [ARD_NPORT-1:0] aged_pick;
  reg [ARD_NPORT-1:0] pick;
  always @(*) begin
    if (|rt_req) begin
      class_pick = ard_rr_pick(rt_req, rt_next_q);
    end else if (|ll_req) begin
      class_pick = ard_rr_pick(ll_req, ll_next_q);
    end else begin
      class_pick = ard_rr_pick(be_req, be_next_q);
    end
    aged_pick = ard_rr_pick(aged_req, aged_next_q);
    pick = use_aged ? aged_pick : class_pick;
    arb_grant = pick & {ARD_NPORT{arb_take}};
  end

  // Encode the winner
  always @(*) begin
    grant_idx = {ARD_PORT_W{1'b0}};
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      if (pick[port]) begin
        grant_idx = grant_idx | port[ARD_PORT_W-1:0];
      end
    end
  end

  // Advance the winning class past the winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_next_q <= {ARD_PORT_W{1'b0}};
      ll_next_q <= {ARD_PORT_W{1'b0}};
      be_next_q <= {ARD_PORT_W{1'b0}};
    end else if (arb_take && !use_aged) begin
      if (|rt_req) begin
        rt_next_q <= grant_idx + 3'd1;
      end else if (|ll_req) begin
        ll_next_q <= grant_idx + 3'd1;
      end else if (|be_req) begin
        be_next_q <= grant_idx + 3'd1;
      end
    end
  end

  // Track the kind of the last take and advance the aged pointer past an aged winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_next_q <= {ARD_PORT_W{1'b0}};
      aged_turn_q <= 1'b0;
    end else if (arb_take && |arb_req) begin
      aged_turn_q <= use_aged;
      if (use_aged) begin
        aged_next_q <= grant_idx + 3'd1;
      end
    end
  end

  // Count the cycles each port has waited since its last take
  // The flag is formed from the count before the increment and cleared by the take at the end, so
  // the late grant only gates it. A port's next request is never aged in the cycle after its take.
  generate
    for (gport = 0; gport < ARD_NPORT; gport = gport + 1) begin : g_wait
      reg  [WAIT_W-1:0] count_q;
      reg               flag_q;
      wire              full;
      wire [  WAIT_W:0] count_up;
      wire              aged_hold;
      wire              aged_step;

      assign full      = &count_q;
      assign count_up  = {1'b0, count_q} + {{WAIT_W{1'b0}}, 1'b1};
      assign aged_hold = count_q >= csr_age_limit;
      assign aged_step = count_up >= {1'b0, csr_age_limit};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {WAIT_W{1'b0}};
          flag_q  <= 1'b0;
        end else if (arb_grant[gport]) begin
          count_q <= {WAIT_W{1'b0}};
          flag_q  <= 1'b0;
        end else if (arb_wait[gport]) begin
          count_q <= full ? count_q : count_up[WAIT_W-1:0];
          flag_q  <= aged_step;
        end else begin
          flag_q <= aged_hold;
        end
      end

      assign aged_q[gport] = flag_q;
    end
  endgenerate

endmodule
