# The stage-1 fields of the R path are left unmatched, with their valid flag, so that each side's fields are
# judged only where a push into the output FIFO reads them.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/axi/ard_axi_ring.v gold/rtl/axi/ard_axi_rring.v gold/rtl/axi/ard_axi_rpick.v gold/rtl/axi/ard_axi_rret.v gold/rtl/axi/ard_axi_rport.v
prep -top ard_axi_rport

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/axi/ard_axi_ring.v gate/rtl/axi/ard_axi_rring.v gate/rtl/axi/ard_axi_rpick.v gate/rtl/axi/ard_axi_rret.v gate/rtl/axi/ard_axi_rport.v
prep -top ard_axi_rport

[match ard_axi_rret]
gold-nomatch s1_*
gate-nomatch s1_*

[collect ard_axi_rret]
group *

[strategy simple]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
