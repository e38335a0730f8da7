// Insert arbiter aging checker

module ard_qos_arb_sva #(
    parameter int NPORT = 8,
    parameter int WAIT_MAX = 4095
) (
    input               clk,
    input               rst_n,
    input [  NPORT-1:0] arb_req,
    input [  NPORT-1:0] arb_wait,
    input               arb_age_ok,
    input               arb_take,
    input [2*NPORT-1:0] csr_qos_class,
    input [       11:0] csr_age_limit,
    input [  NPORT-1:0] arb_grant,
    input [  NPORT-1:0] aged_q
);

  // An aged port that stays offered is reached by the aged turns within one rotation of the other
  // ports, and every second take is an aged turn
  localparam int TAKES = 2 * NPORT;

  wire             take = |arb_grant;
  wire [NPORT-1:0] aged_req = arb_req & aged_q & {NPORT{arb_age_ok}};

  // Highest class offered, and the class of the winner
  function automatic logic [1:0] class_of(input int p);
    logic [1:0] c;
    c = csr_qos_class[p*2+:2];
    return (c == 2'd2 || c == 2'd1) ? c : 2'd0;
  endfunction

  logic [1:0] top_class;
  logic [1:0] grant_class;
  always_comb begin
    top_class   = 2'd0;
    grant_class = 2'd0;
    for (int p = 0; p < NPORT; p++) begin
      if (arb_req[p] && class_of(p) > top_class) top_class = class_of(p);
      if (arb_grant[p]) grant_class = class_of(p);
    end
  end

  // Count each port's wait since its take, and the takes an aged and offered port has seen
  int         wait_q       [NPORT];
  int         run_q        [NPORT];
  logic [NPORT-1:0] taken_q;
  logic [11:0] limit_q;
  logic        started_q;
  logic        aged_turn_q;
  wire         aged_turn = |aged_req && !aged_turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        wait_q[p] <= 0;
        run_q[p]  <= 0;
      end
      taken_q     <= '0;
      limit_q     <= '0;
      started_q   <= 1'b0;
      aged_turn_q <= 1'b0;
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        if (arb_grant[p]) wait_q[p] <= 0;
        else if (arb_wait[p] && wait_q[p] < WAIT_MAX) wait_q[p] <= wait_q[p] + 1;
        if (take) run_q[p] <= (aged_req[p] && !arb_grant[p]) ? run_q[p] + 1 : 0;
      end
      taken_q   <= arb_grant;
      limit_q   <= csr_age_limit;
      started_q <= 1'b1;
      if (take) aged_turn_q <= aged_turn;
    end
  end

  // The aged flag follows the wait exactly, and a take clears it for one cycle
  for (genvar gp = 0; gp < NPORT; gp++) begin : g_port
    a_aged_not_early :
    assert property (@(posedge clk) disable iff (!rst_n) started_q && aged_q[gp] |-> wait_q[gp] >= int'(limit_q))
    else $error("port %0d aged after %0d cycles of waiting, AGE %0d", gp, wait_q[gp], limit_q);

    a_aged_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && !taken_q[gp] && wait_q[gp] >= int'(limit_q) |-> aged_q[gp])
    else $error("port %0d not aged after %0d cycles of waiting, AGE %0d", gp, wait_q[gp], limit_q);

    a_aged_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        take && aged_req[gp] && run_q[gp] >= TAKES - 1 |-> arb_grant[gp])
    else $error("aged port %0d passed over for %0d takes", gp, run_q[gp] + 1);

    c_aged_wait :
    cover property (@(posedge clk) disable iff (!rst_n) take && aged_req[gp] && run_q[gp] > 0 && arb_grant[gp]);
  end

  // Aged and class turns alternate while an aged port is offered
  a_aged_turn :
  assert property (@(posedge clk) disable iff (!rst_n) take && aged_turn |-> (arb_grant & ~aged_req) == '0)
  else $error("aged turn given to port %b, aged ports %b", arb_grant, aged_req);

  a_class_turn :
  assert property (@(posedge clk) disable iff (!rst_n) take && !aged_turn |-> grant_class == top_class)
  else $error("class turn given to class %0d while class %0d was offered", grant_class, top_class);

  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_grant & ~arb_req) == '0 && $onehot0(arb_grant));

  c_class_after_aged :
  cover property (@(posedge clk) disable iff (!rst_n) take && aged_turn_q && |aged_req);

endmodule
