# The default is combinational, and the bank loop matches exactly one of its 32 slots for every rank and bank,
# so the insert stage shows the two designs equal. The dependency tracker and the free pointers are unchanged
# and are read as black boxes, whose inputs are still compared.

[gold]
read_verilog -sv -Igold/rtl/include -lib gold/rtl/txq/ard_txq_free.v gold/rtl/txq/ard_txq_dep.v
read_verilog -sv -Igold/rtl/include gold/rtl/txq/ard_txq_hit.v gold/rtl/txq/ard_txq_ins.v
prep -top ard_txq_ins

[gate]
read_verilog -sv -Igate/rtl/include -lib gate/rtl/txq/ard_txq_free.v gate/rtl/txq/ard_txq_dep.v
read_verilog -sv -Igate/rtl/include gate/rtl/txq/ard_txq_hit.v gate/rtl/txq/ard_txq_ins.v
prep -top ard_txq_ins

[strategy simple]
use sat
depth 2
