// Round-robin pick

// Return the first request at or after the start port as a one-hot vector, else the lowest
// request. Callers keep the start one above their last grant, so the last winner goes to the
// back of the order. ard_defs.vh must be included first.
function [ARD_NPORT-1:0] ard_rr_pick;
  input [ARD_NPORT-1:0] req;
  input [ARD_PORT_W-1:0] start;
  reg [ARD_NPORT-1:0] upper;
  reg [ARD_NPORT-1:0] pool;
  begin
    upper = req & ~(({{(ARD_NPORT - 1) {1'b0}}, 1'b1} << start) - {{(ARD_NPORT - 1) {1'b0}}, 1'b1});
    pool = (|upper) ? upper : req;
    ard_rr_pick = pool & (~pool + {{(ARD_NPORT - 1) {1'b0}}, 1'b1});
  end
endfunction
