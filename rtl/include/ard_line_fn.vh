// One-hot helpers of the ECC cache line vectors

// The including module defines LINES and LINE_W.
function automatic [LINE_W-1:0] encode;
  input [LINES-1:0] onehot;
  integer n;
  begin
    encode = {LINE_W{1'b0}};
    for (n = 0; n < LINES; n = n + 1) begin
      if (onehot[n]) begin
        encode = encode | n[LINE_W-1:0];
      end
    end
  end
endfunction

// Isolate the lowest set bit
function automatic [LINES-1:0] lowest;
  input [LINES-1:0] cand;
  begin
    lowest = cand & (~cand + 1'b1);
  end
endfunction
