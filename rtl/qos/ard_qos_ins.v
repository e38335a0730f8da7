// Insert register

module ard_qos_ins #(
    parameter DATA_W = 66
) (
    input                     clk,
    input                     rst_n,
    input      [         7:0] ins_grant,
    input                     ins_urgent,
    input      [8*DATA_W-1:0] ins_data_in,
    input                     ins_ready,
    input                     ins_drop,
    output reg                ins_valid,
    output reg [         2:0] ins_port,
    output reg [  DATA_W-1:0] ins_data,
    output reg                ins_urgent_q,
    output reg                park_valid
);

  // Only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg     [ARD_PORT_W-1:0] grant_idx;
  reg     [    DATA_W-1:0] grant_data;
  reg     [ARD_PORT_W-1:0] park_port;
  reg     [    DATA_W-1:0] park_data;
  wire                     ins_free;

  integer                  port;

  // Select the granted request
  always @(*) begin
    grant_idx  = {ARD_PORT_W{1'b0}};
    grant_data = {DATA_W{1'b0}};
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      if (ins_grant[port]) begin
        grant_idx  = grant_idx | port[ARD_PORT_W-1:0];
        grant_data = grant_data | ins_data_in[port*DATA_W+:DATA_W];
      end
    end
  end

  assign ins_free = !ins_valid || ins_ready || ins_drop;

  // Load on a grant, hold until taken or dropped
  // A dropped request has been copied out by the caller. An urgent grant may find a request that the
  // queue holds back. That request moves to the park register and returns to the insert register, ahead
  // of any new grant, once the urgent one is taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_valid    <= 1'b0;
      ins_port     <= {ARD_PORT_W{1'b0}};
      ins_data     <= {DATA_W{1'b0}};
      ins_urgent_q <= 1'b0;
    end else if (|ins_grant) begin
      ins_valid    <= 1'b1;
      ins_port     <= grant_idx;
      ins_data     <= grant_data;
      ins_urgent_q <= ins_urgent;
    end else if (ins_free && park_valid) begin
      ins_valid    <= 1'b1;
      ins_port     <= park_port;
      ins_data     <= park_data;
      ins_urgent_q <= 1'b0;
    end else if (ins_ready || ins_drop) begin
      ins_valid <= 1'b0;
    end
  end

  // Park a request that an urgent grant displaces
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid <= 1'b0;
      park_port  <= {ARD_PORT_W{1'b0}};
      park_data  <= {DATA_W{1'b0}};
    end else if ((|ins_grant) && !ins_free) begin
      park_valid <= 1'b1;
      park_port  <= ins_port;
      park_data  <= ins_data;
    end else if (ins_free && !(|ins_grant)) begin
      park_valid <= 1'b0;
    end
  end

endmodule
