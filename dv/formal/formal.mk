# Formal proofs: every job must end in PASS

FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_PAR ?= 2
FORMAL_JOBS := \
  ref/fv_ref.sby:prove \
  ref/fv_ref.sby:cover \
  bnk/fv_bnk.sby:prove \
  bnk/fv_bnk.sby:cover \
  txq/fv_txq.sby:bmc \
  txq/fv_txq.sby:cover \
  sch/fv_sch.sby:bmc \
  sch/fv_sch.sby:cover

.PHONY: formal

formal:
	@echo "== formal: SymbiYosys jobs"
	bash dv/formal/run_formal.sh $(FORMAL_BUILD) $(FORMAL_PAR) $(FORMAL_JOBS)
