# The stage-1 fields of the R path reach the ports only through a push into the output FIFO, so the job
# compares the return stages flattened with their FIFOs. The fields, their valid flag and the FIFO's write
# data are left unmatched so that each side's fields are judged only where a push writes them into the FIFO.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/axi/ard_axi_ring.v gold/rtl/axi/ard_axi_rret.v
prep -top ard_axi_rret
flatten
prep -top ard_axi_rret

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/axi/ard_axi_ring.v gate/rtl/axi/ard_axi_rret.v
prep -top ard_axi_rret
flatten
prep -top ard_axi_rret

[match ard_axi_rret]
gold-nomatch s1_*
gate-nomatch s1_*
gold-nomatch out_data
gate-nomatch out_data
gold-nomatch u_out_fifo.push_data
gate-nomatch u_out_fifo.push_data

[collect ard_axi_rret]
group *

[strategy simple]
use sat
depth 2
