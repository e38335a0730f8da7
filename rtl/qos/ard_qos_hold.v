// Write hold registers

module ard_qos_hold #(
    parameter WR_DATA_W = 133
) (
    input                                clk,
    input                                rst_n,
    input                                txq_wr_ins_ready,
    input                                txq_wr_ins_held,
    input                                txq_wr_ins_wait_valid,
    input      [                    4:0] txq_wr_ins_wait_idx,
    input      [                   31:0] txq_wq_ready,
    input                                wr_issue,
    input      [                    4:0] wr_issue_idx,
    input                                qos_wr_ins_valid,
    input      [                    2:0] qos_wr_ins_port,
    input      [                    1:0] qos_wr_ins_src,
    input      [                   27:0] qos_wr_ins_laddr,
    input      [          WR_DATA_W-1:0] wr_ins_data,
    input                                ins_returned,
    input      [                    7:0] wr_grant,
    input                                int_wr_grant,
    input                                ins_wr_grant_any,
    input                                ihold_grant,
    input                                wr_park,
    output reg                           wr_held_q,
    output reg [                    7:0] hold_valid_q,
    output reg [        8*WR_DATA_W-1:0] hold_data_q,
    output reg [                    7:0] hold_port_busy,
    output reg [                    7:0] retry_first,
    output                               retry_any,
    output                               ihold_ready,
    output                               ihold_busy,
    output reg [          WR_DATA_W-1:0] ihold_data_q,
    output reg [                   31:0] hold_aged_q,
    output reg                           qos_wr_drain,
    output                               qos_wr_ins_line_held,
    output                               qos_wr_hold_busy,
    output                               qos_init_held
);

  // Only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LADDR_LSB = ARD_RANK_W + ARD_BANK_W + ARD_ROW_W + ARD_COL_W + ARD_WBL_W + ARD_MASK_W;
  localparam HOLD_N = ARD_NPORT + 1;
  localparam IHOLD = ARD_NPORT;

  reg  [          ARD_WQ_W-1:0] wr_held_wait_q;
  reg                           wr_held_wait_valid_q;
  reg  [          ARD_NPORT-1:0] hold_retry_q;
  reg  [ARD_NPORT*ARD_WQ_W-1:0] hold_wait_q;
  reg  [  ARD_NPORT*HOLD_N-1:0] hold_older_q;
  reg  [  ARD_NPORT*HOLD_N-1:0] hold_same_q;
  reg  [         ARD_NPORT-1:0] hold_line_wait;
  reg  [         ARD_NPORT-1:0] hold_ready;
  wire [            HOLD_N-1:0] hold_all_valid;
  reg  [            HOLD_N-1:0] ins_line_eq;
  wire [            HOLD_N-1:0] ins_older;
  wire                          ins_is_port;
  wire                          wr_move;
  wire                          wr_move_port;
  wire                          wr_move_int;
  reg                           ihold_valid_q;
  reg                           ihold_retry_q;
  reg  [          ARD_WQ_W-1:0] ihold_wait_q;
  reg                           init_park_q;
  reg                           ins_held_q;
  reg  [          ARD_WQ_N-1:0] wait_ready;
  reg  [          ARD_WQ_N-1:0] hold_aged_d;

  integer                       port;
  integer                       column;

  // Move a write held for its line out of the insert register
  // The queue's held flag is registered, so the move adds nothing behind the queue's ready. Only
  // a request that the insert register keeps is marked. A port write goes to its port's hold, a
  // scrub or init write to the internal hold, and an ECC write-back is never moved.
  assign ins_is_port = (qos_wr_ins_src == ARD_WSRC_PORT);
  assign wr_move = wr_held_q && !txq_wr_ins_ready;
  assign wr_move_port = wr_move && ins_is_port;
  assign wr_move_int = wr_move && !ins_is_port;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_held_q            <= 1'b0;
      wr_held_wait_q       <= {ARD_WQ_W{1'b0}};
      wr_held_wait_valid_q <= 1'b0;
    end else begin
      wr_held_q            <= txq_wr_ins_held && (qos_wr_ins_src != ARD_WSRC_ECCWB) && !wr_held_q && !int_wr_grant;
      wr_held_wait_q       <= txq_wr_ins_wait_idx;
      wr_held_wait_valid_q <= txq_wr_ins_wait_valid;
    end
  end

  // Keep the moving port off the arbiter, so its writes stay in order
  always @(*) begin
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      hold_port_busy[port] = wr_held_q && ins_is_port && (qos_wr_ins_port == port[ARD_PORT_W-1:0]);
    end
  end

  // Compare the insert line with the line of every held write
  // A port write is held behind every held write of its line that came before it. Every held write
  // came before a new one, and a returned write keeps the age of its first hold. The compare uses
  // registers only and runs beside the queue's own line compare.
  assign hold_all_valid = {ihold_valid_q, hold_valid_q};
  assign ins_older = ins_returned ? hold_older_q[qos_wr_ins_port*HOLD_N+:HOLD_N] : {HOLD_N{1'b1}};

  always @(*) begin
    for (column = 0; column < ARD_NPORT; column = column + 1) begin
      ins_line_eq[column] = (hold_data_q[column*WR_DATA_W+LADDR_LSB+:ARD_LADDR_W] == qos_wr_ins_laddr);
    end
    ins_line_eq[IHOLD] = (ihold_data_q[LADDR_LSB+:ARD_LADDR_W] == qos_wr_ins_laddr);
  end

  assign qos_wr_ins_line_held = qos_wr_ins_valid && ins_is_port &&
      |(hold_all_valid & ins_line_eq & ins_older);

  // Return held writes oldest first and ahead of every new port write
  // A new write of the line could otherwise enter first and hold the returning write again, and
  // strict class priority would let one busy port do that on every round. A hold that waits for an
  // earlier hold of its line is not ready, so it holds back no new write.
  always @(*) begin
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      hold_line_wait[port] = |(hold_all_valid & hold_older_q[port*HOLD_N+:HOLD_N] & hold_same_q[port*HOLD_N+:HOLD_N]);
      hold_ready[port] = hold_valid_q[port] && hold_retry_q[port] && !hold_line_wait[port];
    end
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      retry_first[port] = hold_ready[port] && !(|(hold_ready & hold_older_q[port*HOLD_N+:ARD_NPORT]));
    end
  end

  assign retry_any = |hold_ready;

  // Hold one write per port until the youngest write of its line issues
  // A retry goes through the insert check again. A new write keeps its age bits cleared in every
  // other hold, so it is younger than each, while a returned write that is held again keeps its age
  // and its bit in the others. The line bits are taken again at every move.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= {ARD_NPORT{1'b0}};
      hold_retry_q <= {ARD_NPORT{1'b0}};
      hold_wait_q  <= {(ARD_NPORT * ARD_WQ_W) {1'b0}};
      hold_data_q  <= {(ARD_NPORT * WR_DATA_W) {1'b0}};
      hold_older_q <= {(ARD_NPORT * HOLD_N) {1'b0}};
      hold_same_q  <= {(ARD_NPORT * HOLD_N) {1'b0}};
    end else begin
      for (port = 0; port < ARD_NPORT; port = port + 1) begin
        for (column = 0; column < ARD_NPORT; column = column + 1) begin
          if (wr_move_port && !ins_returned && qos_wr_ins_port == column[ARD_PORT_W-1:0]) begin
            hold_older_q[port*HOLD_N+column] <= 1'b0;
          end
        end
        if (wr_move_int && !ins_returned) begin
          hold_older_q[port*HOLD_N+IHOLD] <= 1'b0;
        end
        if (wr_move_port && qos_wr_ins_port == port[ARD_PORT_W-1:0]) begin
          if (!ins_returned) begin
            hold_older_q[port*HOLD_N+:HOLD_N] <= hold_all_valid;
          end
          hold_same_q[port*HOLD_N+:HOLD_N] <= ins_line_eq;
          hold_valid_q[port] <= 1'b1;
          hold_retry_q[port] <= !wr_held_wait_valid_q ||
              (wr_issue && wr_issue_idx == wr_held_wait_q);
          hold_wait_q[port*ARD_WQ_W+:ARD_WQ_W] <= wr_held_wait_q;
          hold_data_q[port*WR_DATA_W+:WR_DATA_W] <= wr_ins_data;
        end else if (wr_grant[port] && hold_valid_q[port]) begin
          hold_valid_q[port] <= 1'b0;
          hold_retry_q[port] <= 1'b0;
        end else if (wr_issue && wr_issue_idx == hold_wait_q[port*ARD_WQ_W+:ARD_WQ_W]) begin
          hold_retry_q[port] <= hold_valid_q[port];
        end
      end
    end
  end

  // Hold one scrub or init write until the youngest write of its line issues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ihold_valid_q <= 1'b0;
      ihold_retry_q <= 1'b0;
      ihold_wait_q  <= {ARD_WQ_W{1'b0}};
      ihold_data_q  <= {WR_DATA_W{1'b0}};
    end else if (wr_move_int) begin
      ihold_valid_q <= 1'b1;
      ihold_retry_q <= !wr_held_wait_valid_q || (wr_issue && wr_issue_idx == wr_held_wait_q);
      ihold_wait_q  <= wr_held_wait_q;
      ihold_data_q  <= wr_ins_data;
    end else if (ihold_grant) begin
      ihold_valid_q <= 1'b0;
      ihold_retry_q <= 1'b0;
    end else if (wr_issue && wr_issue_idx == ihold_wait_q) begin
      ihold_retry_q <= ihold_valid_q;
    end
  end

  // Mark the writes that held writes wait for
  always @(*) begin
    hold_aged_d = {ARD_WQ_N{1'b0}};
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      if (hold_valid_q[port] && !hold_retry_q[port]) begin
        hold_aged_d[hold_wait_q[port*ARD_WQ_W+:ARD_WQ_W]] = 1'b1;
      end
    end
    if (ihold_valid_q && !ihold_retry_q) begin
      hold_aged_d[ihold_wait_q] = 1'b1;
    end
  end

  // Find the awaited writes that are ready to issue
  always @(*) begin
    wait_ready = hold_aged_d;
    if (ins_held_q && wr_held_wait_valid_q) begin
      wait_ready[wr_held_wait_q] = 1'b1;
    end
    wait_ready = wait_ready & txq_wq_ready;
  end

  // Drain writes while a write that a held write waits for is ready
  // That write is also picked as an aged write, so the held write's wait ends with its WR. The
  // drain waits while that write still waits for older reads of its line, which need read mode.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_aged_q  <= {ARD_WQ_N{1'b0}};
      qos_wr_drain <= 1'b0;
      ins_held_q   <= 1'b0;
    end else begin
      hold_aged_q  <= hold_aged_d;
      qos_wr_drain <= |wait_ready;
      ins_held_q   <= txq_wr_ins_held;
    end
  end

  // Note an init write that an ECC write-back parks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_park_q <= 1'b0;
    end else if (ins_wr_grant_any && qos_wr_ins_valid && !txq_wr_ins_ready && !wr_held_q) begin
      init_park_q <= (qos_wr_ins_src == ARD_WSRC_ZERO);
    end
  end

  assign qos_wr_hold_busy = (|hold_valid_q) || ihold_valid_q || (qos_wr_ins_valid && ins_returned);

  // Keep initialization busy until its last write has left the insert register and the holds
  assign qos_init_held = (qos_wr_ins_valid && qos_wr_ins_src == ARD_WSRC_ZERO) ||
      (ihold_valid_q && ihold_data_q[WR_DATA_W-1-:ARD_WSRC_W] == ARD_WSRC_ZERO) ||
      (wr_park && init_park_q);

  assign ihold_ready = ihold_valid_q && ihold_retry_q;
  assign ihold_busy = ihold_valid_q || (wr_held_q && !ins_is_port);

endmodule
