# Ardara-DDRC build and check targets

SEED ?= 1
JOBS ?= 4
ONLY ?=
SIMS ?= sim,vl
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
VL_BUILD_JOBS ?= 4

include tools/tools.mk

RTL_SIM_F := rtl/ard_ddrc.f
RTL_SYN_F := rtl/ard_ddrc_syn.f
TEST_LIST := dv/tests/cases/regress.txt
KNOWN_LIST := dv/tests/cases/known_issues.txt
TOP := ard_ddrc

export VL_BUILD_JOBS SIM_RUN SIM_TOP_OPT SIM_FILE_OPT SIM_CACHE_OPT SIM_RANDOM_START VERILATOR

.PHONY: all lint lint-verilator lint-slang test elab mutants clean help

all: lint test elab

help:
	@echo "make lint   Verilator -Wall and slang on the simulation and synthesis builds"
	@echo "make test   unit and top-level tests in the simulator and in Verilator (ONLY=regex, SIMS=sim,vl)"
	@echo "make elab   elaboration check: no latch, loop, undriven or multiply driven net"
	@echo "make coverage  line, branch and cover-point coverage in Verilator over the regression"
	@echo "make formal  SymbiYosys proofs"
	@echo "make mutants  run the mutant table against the tests of the enabled units"
	@echo "make model  model-check the ordering protocol (outside CI)"

lint: lint-verilator lint-slang

lint-verilator:
	@echo "== lint: Verilator -Wall, simulation build"
	$(VERILATOR) --lint-only -Wall -F $(RTL_SIM_F) --top-module $(TOP)
	@echo "== lint: Verilator -Wall, synthesis build"
	$(VERILATOR) --lint-only -Wall -F $(RTL_SYN_F) rtl/lib/asap7/fakeregfile_128x64.v --top-module $(TOP)

lint-slang:
	@echo "== lint: slang, simulation build"
	$(SLANG) --top $(TOP) -Wextra -Werror -F $(RTL_SIM_F)
	@echo "== lint: slang, synthesis build"
	$(SLANG) --top $(TOP) -Wextra -Werror -F $(RTL_SYN_F) rtl/lib/asap7/fakeregfile_128x64.v

test:
	@echo "== test: $(TEST_LIST)"
	python3 dv/run_tests.py --list $(TEST_LIST) --known $(KNOWN_LIST) --build $(BUILD)/test \
	  --jobs $(JOBS) --sims $(SIMS) $(if $(ONLY),--only '$(ONLY)')

elab:
	@echo "== elab: synthesis file list"
	$(ELAB_RUN) $(ELAB_TOP_OPT) $(TOP) $(ELAB_BLACKBOX_OPT) rtl/lib/asap7/fakeregfile_128x64.v \
	  $(ELAB_FILE_OPT) $(RTL_SYN_F)

mutants:
	@echo "== mutants: dv/mutants/mutants.tsv"
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --enabled dv/mutants/enabled.txt \
	  --build $(BUILD)/mutants --jobs $(JOBS)

include dv/model/model.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

clean:
	rm -rf $(BUILD)
