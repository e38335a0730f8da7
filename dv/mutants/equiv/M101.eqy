# The narrower zero is extended to the pointer's width, so the reset value is unchanged.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/ecc/ard_ecc_chkq.v
prep -top ard_ecc_chkq

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/ecc/ard_ecc_chkq.v
prep -top ard_ecc_chkq

[strategy simple]
use sat
depth 2
