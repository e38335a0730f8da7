// Entry age counters

module ard_qos_age #(
    parameter ENTRIES = 64,
    parameter IDX_W   = 6
) (
    input                   clk,
    input                   rst_n,
    input                   alloc_valid,
    input  [     IDX_W-1:0] alloc_idx,
    input  [          11:0] csr_age_limit,
    output [ ENTRIES*8-1:0] age_view,
    output [   ENTRIES-1:0] age_aged,
    output [ENTRIES*12-1:0] age_next
);

  localparam COUNT_W = 12;
  localparam VIEW_W = 8;

  genvar entry;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      reg  [COUNT_W-1:0] count_q;
      reg  [ VIEW_W-1:0] view_q;
      reg                aged_q;
      wire [COUNT_W-1:0] count_next;

      // Clear on allocation, else count up and saturate
      assign count_next = (alloc_valid && alloc_idx == entry[IDX_W-1:0]) ? {COUNT_W{1'b0}} :
                          (&count_q) ? count_q : count_q + 12'd1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {COUNT_W{1'b0}};
          view_q  <= {VIEW_W{1'b0}};
          aged_q  <= 1'b0;
        end else begin
          count_q <= count_next;
          view_q  <= (|count_next[COUNT_W-1:VIEW_W]) ? {VIEW_W{1'b1}} : count_next[VIEW_W-1:0];
          aged_q  <= (count_next >= csr_age_limit);
        end
      end

      assign age_view[entry*VIEW_W+:VIEW_W]   = view_q;
      assign age_aged[entry]                  = aged_q;
      assign age_next[entry*COUNT_W+:COUNT_W] = count_next;
    end
  endgenerate

endmodule
