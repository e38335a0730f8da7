# The held fill's real-time flag is read only together with its valid flag, so both are left unmatched and
# each side's flag is judged only where the valid flag lets it reach the class of the internal read. The
# cache, check-byte queue and scrubber are read as black boxes because their source is the same on both
# sides, so their outputs are equal free inputs and every input to them is compared.

[gold]
read_verilog -sv -lib -Igold/rtl/include gold/rtl/ecc/ard_ecc_chkq.v gold/rtl/ecc/ard_ecc_cache.v gold/rtl/ecc/ard_ecc_scrub.v
read_verilog -sv -Igold/rtl/include gold/rtl/ecc/ard_ecc.v
prep -top ard_ecc

[gate]
read_verilog -sv -lib -Igate/rtl/include gate/rtl/ecc/ard_ecc_chkq.v gate/rtl/ecc/ard_ecc_cache.v gate/rtl/ecc/ard_ecc_scrub.v
read_verilog -sv -Igate/rtl/include gate/rtl/ecc/ard_ecc.v
prep -top ard_ecc

[match ard_ecc]
gold-nomatch fill_rt_q
gate-nomatch fill_rt_q
gold-nomatch fill_valid_q
gate-nomatch fill_valid_q

[partition ard_ecc]
amend ecc_ird_rsv ecc_ird_class
amend ecc_ird_eline ecc_ird_class

[strategy simple]
use sat
depth 2
