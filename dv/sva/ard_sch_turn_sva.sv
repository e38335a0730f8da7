// Read and write turn checker

module ard_sch_turn_sva #(
    parameter int RQ_N = 64,
    parameter int WQ_N = 32,
    parameter int TURN = 64
) (
    input            clk,
    input            rst_n,
    input            wr_mode_q,
    input            sch_aged_off,
    input [RQ_N-1:0] rq_live,
    input [RQ_N-1:0] qos_rq_aged,
    input [WQ_N-1:0] wq_live,
    input [WQ_N-1:0] qos_wq_aged,
    input            wr_avail_any,
    input            rd_avail_any,
    input            due_stop,
    input            dep_serve,
    input            wq_at_hi,
    input            wq_at_lo,
    input            aged_enter,
    input            aged_leave,
    input            keep_rd,
    input            keep_wr
);

  // A switch that the turn rules allow lands one cycle after the registered summary shows the aged
  // entry, so an aged entry can see the other direction for the turn and one more cycle.
  localparam int LIMIT = TURN + 1;

  wire rd_waits = wr_mode_q && |(rq_live & qos_rq_aged) && !sch_aged_off;
  wire wr_waits = !wr_mode_q && |(wq_live & qos_wq_aged) && !sch_aged_off;

  // Count the cycles an aged entry has waited in the other direction
  int rd_run_q;
  int wr_run_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_run_q <= 0;
      wr_run_q <= 0;
    end else begin
      rd_run_q <= rd_waits ? rd_run_q + 1 : 0;
      wr_run_q <= wr_waits ? wr_run_q + 1 : 0;
    end
  end

  a_aged_read_ends_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_waits |-> rd_run_q < LIMIT)
  else $error("an aged read waited %0d cycles in write mode", rd_run_q + 1);

  a_aged_write_enters_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_waits |-> wr_run_q < LIMIT)
  else $error("an aged write waited %0d cycles in read mode", wr_run_q + 1);

  // Switches made by aging alone, and watermark switches held back by a turn
  c_aged_leave :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_mode_q && aged_leave && wr_avail_any && !due_stop &&
      !(rd_avail_any && wq_at_lo && !dep_serve));
  c_aged_enter :
  cover property (@(posedge clk) disable iff (!rst_n)
      !wr_mode_q && aged_enter && !due_stop && !(wq_at_hi || !rd_avail_any || dep_serve));
  c_turn_keep_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      !wr_mode_q && keep_rd && wr_avail_any && !due_stop && (wq_at_hi || dep_serve));
  c_turn_keep_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_mode_q && keep_wr && wr_avail_any && !due_stop && rd_avail_any && wq_at_lo && !dep_serve);

endmodule
