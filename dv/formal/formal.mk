# Formal proofs: every job must end in PASS, or in FAIL if it is a listed known issue

FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_PAR ?= 2
# List the jobs longest first, so that the last to start are the short ones
FORMAL_JOBS := \
  sch/fv_sch.sby:bmc \
  sch/fv_sch.sby:rt_bmc \
  ref/fv_ref.sby:cover \
  ref/fv_ref.sby:prove \
  sch/fv_sch.sby:rt_ref \
  bnk/fv_bnk.sby:prove \
  sch/fv_sch.sby:rt_deep \
  sch/fv_sch.sby:cover \
  bnk/fv_bnk.sby:cover \
  sch/fv_sch.sby:rt_cover \
  txq/fv_txq.sby:prove \
  txq/fv_txq.sby:cover

# Known failures, each in the README's known issues
FORMAL_KNOWN := sch/fv_sch.sby:rt_deep

.PHONY: formal

formal:
	@echo "== formal: SymbiYosys jobs"
	FORMAL_KNOWN="$(FORMAL_KNOWN)" bash dv/formal/run_formal.sh $(FORMAL_BUILD) $(FORMAL_PAR) $(FORMAL_JOBS)
