# The answer's ok flag leaves the ECC unit unchanged and is read only by the queue's lookup tracker and by
# the lookup pipeline itself, each time together with the answer's valid flag. The job joins the lookup
# pipeline to that tracker, with the answer inside, and leaves both flags and the tracker's decodes of the
# answer unmatched so that each side's ok flag is judged only where the valid flag lets it through.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/ecc/ard_ecc_cache_look.v gold/rtl/txq/ard_txq_ecc.v gold/dv/mutants/equiv/eqv_look_txq.v
hierarchy -top eqv_look_txq
proc
flatten
setundef -undriven -expose
prep -top eqv_look_txq
memory_map

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/ecc/ard_ecc_cache_look.v gate/rtl/txq/ard_txq_ecc.v gate/dv/mutants/equiv/eqv_look_txq.v
hierarchy -top eqv_look_txq
proc
flatten
setundef -undriven -expose
prep -top eqv_look_txq
memory_map

[match eqv_look_txq]
gold-nomatch *ecc_rsp_ok
gate-nomatch *ecc_rsp_ok
gold-nomatch *ecc_rsp_valid
gate-nomatch *ecc_rsp_valid
gold-nomatch *rsp_hot
gate-nomatch *rsp_hot

[collect eqv_look_txq]
group rq_*
group wq_*
group u_txq_ecc.rq_*
group u_txq_ecc.rd_*
group u_txq_ecc.wq_*
group u_txq_ecc.wr_*

[strategy simple]
use sat
depth 2
