// Burst length in bytes

module ard_axi_span (
    input  [ 7:0] burst_len,
    input  [ 2:0] burst_size,
    output [11:0] span_low_mask,
    output [12:0] span_len
);

  // Bytes below the first access and beyond the first beat
  assign span_low_mask = ~(12'hfff << burst_size);
  assign span_len = {5'd0, burst_len} << burst_size;

endmodule
