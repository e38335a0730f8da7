// Timing-set field widening

// Width of a widened field, two bits above ARD_TIM_W for sums of several fields
localparam ARD_TIM_SUM_W = ARD_TIM_W + 2;

// Return one field of a timing-set bus, zero-extended. ard_defs.vh must be included first.
function [ARD_TIM_SUM_W-1:0] ard_tim_field;
  input [ARD_TIM_BUS_W-1:0] tim;
  input integer pos;
  begin
    ard_tim_field = {{(ARD_TIM_SUM_W - ARD_TIM_W) {1'b0}}, tim[pos*ARD_TIM_W+:ARD_TIM_W]};
  end
endfunction
