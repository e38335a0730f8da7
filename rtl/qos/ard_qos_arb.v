// Class-priority round-robin arbiter

module ard_qos_arb (
    input                clk,
    input                rst_n,
    input      [    7:0] arb_req,
    input                arb_take,
    input      [8*2-1:0] csr_qos_class,
    output reg [    7:0] arb_grant
);

  // Only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [ARD_PORT_W-1:0] rt_next_q;
  reg [ARD_PORT_W-1:0] ll_next_q;
  reg [ARD_PORT_W-1:0] be_next_q;
  reg [ARD_NPORT-1:0] rt_req;
  reg [ARD_NPORT-1:0] ll_req;
  reg [ARD_NPORT-1:0] be_req;
  reg [ARD_PORT_W-1:0] grant_idx;

  integer port;

  `include "ard_rr_pick.vh"

  // Split requests by class
  always @(*) begin
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      rt_req[port] = arb_req[port] && (csr_qos_class[port*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_RT);
      ll_req[port] = arb_req[port] && (csr_qos_class[port*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_LL);
      be_req[port] = arb_req[port] && !rt_req[port] && !ll_req[port];
    end
  end

  // Grant the highest class present
  // Pick among the requests, then let the late take signal gate the grant
  reg [ARD_NPORT-1:0] pick;
  always @(*) begin
    if (|rt_req) begin
      pick = ard_rr_pick(rt_req, rt_next_q);
    end else if (|ll_req) begin
      pick = ard_rr_pick(ll_req, ll_next_q);
    end else begin
      pick = ard_rr_pick(be_req, be_next_q);
    end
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
    end else if (arb_take) begin
      if (|rt_req) begin
        rt_next_q <= grant_idx + 3'd1;
      end else if (|ll_req) begin
        ll_next_q <= grant_idx + 3'd1;
      end else if (|be_req) begin
        be_next_q <= grant_idx + 3'd1;
      end
    end
  end

endmodule
