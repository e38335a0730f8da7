ard_axi_sva.sv
ard_bnk_sva.sv
ard_csr_sva.sv
ard_dp_sva.sv
ard_lib_sva.sv
ard_map_sva.sv
ard_phy_sva.sv
ard_qos_sva.sv
ard_ref_sva.sv
ard_sch_sva.sv
ard_seq_sva.sv
ard_txq_sva.sv
ard_ecc_sva.sv
ard_ecc_scrub_sva.sv
ard_ddrc_cover.sv
ard_sch_due_sva.sv
ard_sch_due_bind.sv
ard_bnk_timing_sva.sv
ard_bnk_timing_bind.sv
ard_ref_bound_sva.sv
ard_ref_bound_bind.sv
ard_sch_open_sva.sv
ard_sch_open_bind.sv
ard_sch_turn_sva.sv
ard_sch_turn_bind.sv
ard_sch_offer_sva.sv
ard_sch_offer_bind.sv
ard_sch_aged_sva.sv
ard_sch_aged_bind.sv
ard_qos_arb_sva.sv
ard_qos_arb_bind.sv
ard_txq_order_sva.sv
ard_txq_order_bind.sv
