# The read look-ahead is read only by the column picker, and only for read entries that are valid and ready
# or for a stage-one pick, all of which reset to zero with it. The job joins the look-ahead to the read
# entry flags and the picker, and leaves these registers and the picker's qualified entries unmatched so that
# each side's look-ahead is judged only where an entry or a pick lets it through.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/bnk/ard_bnk_soon.v gold/rtl/txq/ard_txq_hit.v gold/rtl/txq/ard_txq_rq.v gold/rtl/sch/ard_sch_pick.v gold/rtl/sch/ard_sch_col.v gold/dv/mutants/equiv/eqv_soon_col.v
hierarchy -top eqv_soon_col
proc
flatten
setundef -undriven -expose
prep -top eqv_soon_col
memory_map

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/bnk/ard_bnk_soon.v gate/rtl/txq/ard_txq_hit.v gate/rtl/txq/ard_txq_rq.v gate/rtl/sch/ard_sch_pick.v gate/rtl/sch/ard_sch_col.v gate/dv/mutants/equiv/eqv_soon_col.v
hierarchy -top eqv_soon_col
proc
flatten
setundef -undriven -expose
prep -top eqv_soon_col
memory_map

[match eqv_soon_col]
gold-nomatch *bnk_rd_soon
gate-nomatch *bnk_rd_soon
gold-nomatch *rq_valid_q
gate-nomatch *rq_valid_q
gold-nomatch *rq_ready_q
gate-nomatch *rq_ready_q
gold-nomatch entry_*
gate-nomatch entry_*
gold-nomatch u_col.txq_rq_*
gate-nomatch u_col.txq_rq_*
gold-nomatch u_col.rq_avail
gate-nomatch u_col.rq_avail
gold-nomatch u_col.s1_rq_valid_q
gate-nomatch u_col.s1_rq_valid_q

[strategy simple]
use sat
depth 2
