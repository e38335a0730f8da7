# The mutated register drives only the data path's dp_scrub_rd_ue output, so every other output of the data
# path is unchanged, and the job compares the scrubber that reads it. The three scrub-read nets are left
# unmatched so that each side's flags are judged with the register that loads them.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/ecc/ard_ecc_enc.v gold/rtl/ecc/ard_ecc_dec.v gold/rtl/dp/ard_dp_wr.v gold/rtl/dp/ard_dp_rd.v gold/rtl/dp/ard_dp_rmw.v gold/rtl/dp/ard_dp.v gold/rtl/ecc/ard_ecc_scrub.v gold/dv/mutants/equiv/eqv_dp_scrub.v
hierarchy -top eqv_dp_scrub
proc
flatten
setundef -undriven -expose
prep -top eqv_dp_scrub
memory_map

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/ecc/ard_ecc_enc.v gate/rtl/ecc/ard_ecc_dec.v gate/rtl/dp/ard_dp_wr.v gate/rtl/dp/ard_dp_rd.v gate/rtl/dp/ard_dp_rmw.v gate/rtl/dp/ard_dp.v gate/rtl/ecc/ard_ecc_scrub.v gate/dv/mutants/equiv/eqv_dp_scrub.v
hierarchy -top eqv_dp_scrub
proc
flatten
setundef -undriven -expose
prep -top eqv_dp_scrub
memory_map

[match eqv_dp_scrub]
gold-nomatch *scrub_rd_*
gate-nomatch *scrub_rd_*

[collect eqv_dp_scrub]
group *

[strategy simple]
use sat
depth 5
