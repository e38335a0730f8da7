// Register-file macro, ports only

// The macro's contents come from the PDK's views. This declaration gives lint and the elaboration check
// its pins, and leaves it a black box.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
module fakeregfile_128x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input         wen_in,
    input  [ 6:0] raddr_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    output [63:0] rdata_out
);
endmodule
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
