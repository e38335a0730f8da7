// Insert register

module ard_qos_ins #(
    parameter DATA_W = 66
) (
    input                     clk,
    input                     rst_n,
    input      [         7:0] ins_grant,
    input      [8*DATA_W-1:0] ins_data_in,
    input                     ins_ready,
    output reg                ins_valid,
    output reg [         2:0] ins_port,
    output reg [  DATA_W-1:0] ins_data
);

  // Only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg     [ARD_PORT_W-1:0] grant_idx;
  reg     [    DATA_W-1:0] grant_data;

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

  // Load on a grant, hold until taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_valid <= 1'b0;
      ins_port  <= {ARD_PORT_W{1'b0}};
      ins_data  <= {DATA_W{1'b0}};
    end else if (|ins_grant) begin
      ins_valid <= 1'b1;
      ins_port  <= grant_idx;
      ins_data  <= grant_data;
    end else if (ins_ready) begin
      ins_valid <= 1'b0;
    end
  end

endmodule
