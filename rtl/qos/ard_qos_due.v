// Real-time deadline flags

module ard_qos_due #(
    parameter ENTRIES = 64,
    parameter IDX_W   = 6
) (
    input                   clk,
    input                   rst_n,
    input                   alloc_valid,
    input  [     IDX_W-1:0] alloc_idx,
    input  [           2:0] alloc_port,
    input  [ENTRIES*12-1:0] age_next,
    input  [       8*2-1:0] csr_qos_class,
    input  [      8*12-1:0] csr_qos_deadline,
    output [   ENTRIES-1:0] age_due
);

  // Only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  genvar entry;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      reg  [    ARD_PORT_W-1:0] port_q;
      reg                       due_q;
      wire                      alloc_hit;
      wire [    ARD_PORT_W-1:0] port_next;
      wire [   ARD_CLASS_W-1:0] port_class;
      wire [ARD_DEADLINE_W-1:0] port_deadline;

      // Take the new owner in the allocation cycle
      assign alloc_hit = alloc_valid && alloc_idx == entry[IDX_W-1:0];
      assign port_next = alloc_hit ? alloc_port : port_q;
      assign port_class = csr_qos_class[port_next*ARD_CLASS_W+:ARD_CLASS_W];
      assign port_deadline = csr_qos_deadline[port_next*ARD_DEADLINE_W+:ARD_DEADLINE_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_q <= {ARD_PORT_W{1'b0}};
          due_q  <= 1'b0;
        end else begin
          port_q <= port_next;
          due_q  <= (port_class == ARD_CLASS_RT) &&
                    (age_next[entry*ARD_DEADLINE_W+:ARD_DEADLINE_W] >= port_deadline);
        end
      end

      // The flag registered in the allocation cycle is the previous owner's, so it is masked there
      assign age_due[entry] = due_q && !alloc_hit;
    end
  endgenerate

endmodule
