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

  localparam COUNT_W = 14;
  localparam LIMIT_W = 12;
  localparam VIEW_W = 8;

  // An aged entry sets the top bit of its view and keeps its wait past the limit in 128-cycle steps
  // below it, which fill only when the count saturates, so the aged stay in age order until then.

  wire [ LIMIT_W:0] limit_less;
  wire              limit_zero;
  wire [VIEW_W-1:0] alloc_view;
  wire [VIEW_W-1:0] full_view;

  // Share the limit terms among the entries
  assign limit_less = {1'b0, csr_age_limit} - 13'd1;
  assign limit_zero = ~|csr_age_limit;
  assign alloc_view = {limit_zero, {VIEW_W - 1{1'b0}}};
  assign full_view  = {1'b1, {COUNT_W - LIMIT_W{1'b1}}, ~csr_age_limit[LIMIT_W-1:COUNT_W-VIEW_W+1]};

  genvar entry;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      reg  [COUNT_W-1:0] count_q;
      reg  [ VIEW_W-1:0] view_q;
      reg                aged_q;
      wire               alloc_hit;
      wire               full;
      wire               age_full;
      wire [COUNT_W-1:0] count_step;
      wire [COUNT_W-1:0] count_next;
      wire [  COUNT_W:0] past_limit;
      wire               aged_step;
      wire               aged_next;
      wire [ VIEW_W-1:0] view_next;

      // Clear on allocation, else count up and saturate
      assign alloc_hit  = alloc_valid && alloc_idx == entry[IDX_W-1:0];
      assign full       = &count_q;
      assign count_step = count_q + 14'd1;
      assign count_next = alloc_hit ? {COUNT_W{1'b0}} : full ? count_q : count_step;
      assign age_full   = |count_q[COUNT_W-1:LIMIT_W] || &count_q[LIMIT_W-1:0];

      // Subtract the limit less one from the stored count, so the increment stays off this path.
      // Allocation and saturation take the shared views instead.
      assign past_limit = {1'b0, count_q} - {{COUNT_W - LIMIT_W{limit_less[LIMIT_W]}}, limit_less};
      assign aged_step  = !past_limit[COUNT_W];
      assign aged_next  = alloc_hit ? limit_zero : full || aged_step;

      // Build the view
      assign view_next = alloc_hit ? alloc_view :
                         full ? full_view :
                         aged_step ? {1'b1, past_limit[COUNT_W-1:COUNT_W-VIEW_W+1]} :
                         (|count_q[COUNT_W-1:VIEW_W-1] || &count_q[VIEW_W-2:0]) ? {1'b0, {VIEW_W-1{1'b1}}} :
                         {1'b0, count_step[VIEW_W-2:0]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {COUNT_W{1'b0}};
          view_q  <= {VIEW_W{1'b0}};
          aged_q  <= 1'b0;
        end else begin
          count_q <= count_next;
          aged_q  <= aged_next;
          view_q  <= view_next;
        end
      end

      // Mask the previous owner's view and flag in the allocation cycle, before the count restarts
      assign age_view[entry*VIEW_W+:VIEW_W]   = alloc_hit ? {VIEW_W{1'b0}} : view_q;
      assign age_aged[entry]                  = aged_q && !alloc_hit;
      assign age_next[entry*LIMIT_W+:LIMIT_W] = alloc_hit ? {LIMIT_W{1'b0}} :
                                                age_full ? {LIMIT_W{1'b1}} :
                                                count_step[LIMIT_W-1:0];
    end
  endgenerate

endmodule
