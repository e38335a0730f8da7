# Ardara-DDRC build and check targets

SEED ?= 1
NPROC := $(shell nproc)
JOBS ?= $(NPROC)
ONLY ?=
SIMS ?= sim,vl
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
VL_BUILD_JOBS ?= $(NPROC)
COVERAGE ?= 1
# Allow a mutant row's proof 90 minutes, because the unmutated rt_bmc job of the scheduler took 35 minutes
# on a loaded machine
MUTANTS_FORMAL_TIMEOUT ?= 5400

include tools/tools.mk

RTL_SIM_F := rtl/ard_ddrc.f
RTL_SYN_F := rtl/ard_ddrc_syn.f
TEST_LIST := dv/tests/cases/regress.txt
KNOWN_LIST := dv/tests/cases/known_issues.txt
TOP := ard_ddrc

export VL_BUILD_JOBS SIM_RUN SIM_TOP_OPT SIM_FILE_OPT SIM_CACHE_OPT SIM_PLAIN_ENV SIM_PLAIN_CASES
export SIM_CACHE_SPOILED SIM_RANDOM_START VERILATOR

# ASAP7 platform of the layout flow, used in place
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7_DIR)/lib/NLDM
SYN_LIBS := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/fakeregfile_128x64.lib
SYN_LEFS := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(ASAP7_DIR)/lef/fakeregfile_128x64.lef
SYN_DONT_USE := '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'
SYN_MACRO := fakeregfile_128x64
SYN_SDC := syn/ard_ddrc.sdc syn/ard_ddrc_unplaced.sdc
SYN_UNITS := u_rst_sync u_csr u_seq u_axi u_map u_qos u_txq u_sch u_bnk u_ref u_phy u_dp u_ecc
SYN_THREADS ?= 4

# Layout by unit, smallest first, at both corners of the platform
PNR_SMALL := u_rst_sync u_seq u_ref u_map u_phy u_dp u_bnk u_qos u_csr

# Take the four units past the cell limit by their submodules. A parameter is set as in the parent's
# instance (MODULE:NAME=VALUE), and a parent with its submodules left out (MODULE:-SUBMODULE) is laid
# out as its own logic, with the submodules cut out and their pins made ports.
PNR_AXI := ard_axi_rsplit ard_axi_wport ard_axi_rport ard_axi_wbuf ard_axi_rbuf \
  ard_axi:-ard_axi_wport,-ard_axi_rsplit,-ard_axi_rport,-ard_axi_wbuf,-ard_axi_rbuf
PNR_TXQ := ard_txq_free ard_txq_free:N=32,W=5 ard_txq_ecc ard_txq_rq ard_txq_wq ard_txq_dep ard_txq_ins \
  ard_txq:-ard_txq_ins,-ard_txq_rq,-ard_txq_wq,-ard_txq_ecc
PNR_SCH := ard_sch_any2 ard_sch_col ard_sch_row ard_sch_row:RANK=1 \
  ard_sch:-ard_sch_col,-ard_sch_row,-ard_sch_any2
PNR_ECC := ard_ecc_scrub ard_ecc_chkq ard_ecc_cache_wbb ard_ecc_cache_ent ard_ecc_cache_look ard_ecc_cache_line \
  ard_ecc_cache:-ard_ecc_cache_ent,-ard_ecc_cache_wbb,-ard_ecc_cache_look,-ard_ecc_cache_line \
  ard_ecc:-ard_ecc_cache,-ard_ecc_chkq,-ard_ecc_scrub
# Take the top level's own logic with every unit of SYN_UNITS cut out
PNR_EMPTY :=
PNR_SPACE := $(PNR_EMPTY) $(PNR_EMPTY)
PNR_COMMA := ,
PNR_TOP := $(TOP):$(subst $(PNR_SPACE),$(PNR_COMMA),$(patsubst u_%,-ard_%,$(SYN_UNITS)))
PNR_UNITS ?= $(PNR_SMALL) $(PNR_AXI) $(PNR_TXQ) $(PNR_SCH) $(PNR_ECC) $(PNR_TOP)
PNR_CORES ?= 2
# Lay out this many units side by side, each on PNR_CORES cores
PNR_PARALLEL ?= 1
# Buffer cell and pins that carry a submodule output through a parent's own logic to a port it keeps
PNR_FEED_BUFFER := BUFx2_ASAP7_75t_R A Y
PNR_CELL_LIMIT ?= 40000
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/pnr/ard_unit.sdc
PNR_REPORT := syn/pnr/unit_report.tcl
PNR_LIBS_BC := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz \
  $(ASAP7_LIB)/fakeregfile_128x64.lib

# Gate-level run of the synthesized netlist with the platform's cell models, outside CI. The bound
# checkers reach into RTL internals and are left out of its file list.
GATE_NETLIST := $(BUILD)/synth/$(TOP).v
GATE_CELL_DIR := $(ASAP7_DIR)/verilog/stdcell
GATE_CELLS := $(GATE_CELL_DIR)/asap7sc7p5t_AO_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_OA_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/empty.v
GATE_BENCH := dv/tb/gate.f
GATE_CASES ?= top_smoke top_ecc_smoke
GATE_PLUSARGS := +x_check

.PHONY: all lint lint-verilator lint-slang test regress elab synth pnr gate mutants clean help

all: lint test elab

help:
	@echo "make lint   Verilator -Wall and slang on the simulation and synthesis builds"
	@echo "make test   unit and top-level tests, the simulator on each case's first seed and Verilator on every"
	@echo "            seed (ONLY=regex, SIMS=sim,vl)"
	@echo "make regress  every case and seed in the simulator and in Verilator (before a release, outside CI)"
	@echo "make elab   elaboration check: no latch, loop, undriven or multiply driven net"
	@echo "make synth  synthesis of the full design for ASAP7 at the slow corner, with timing, area and macros"
	@echo "make pnr    synthesis, layout and equivalence check of each unit for ASAP7 (PNR_UNITS=..., outside CI)"
	@echo "make gate   top-level cases on the synthesized netlist from unknown flops (GATE_CASES=..., outside CI)"
	@echo "make coverage  line, branch and cover-point coverage from the Verilator data of make test"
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

# The Verilator leg keeps coverage data, which make coverage reads (COVERAGE=0 to skip). make test runs the
# simulator on each case's first seed and Verilator on every seed; make regress runs every seed in both.
TEST_RUN = python3 dv/run_tests.py --list $(TEST_LIST) --known $(KNOWN_LIST) --build $(BUILD)/test \
  --jobs $(JOBS) $(if $(filter 1,$(COVERAGE)),--coverage $(BUILD)/coverage)

test:
	@echo "== test: $(TEST_LIST), $(JOBS) jobs, simulator on each case's first seed"
	$(TEST_RUN) --sims $(SIMS) --sim-seeds first $(if $(ONLY),--only '$(ONLY)')

regress:
	@echo "== regress: $(TEST_LIST), $(JOBS) jobs, every seed in the simulator and in Verilator"
	$(TEST_RUN) --sims sim,vl --sim-seeds all

elab:
	@echo "== elab: synthesis file list"
	$(ELAB_RUN) $(ELAB_TOP_OPT) $(TOP) $(ELAB_BLACKBOX_OPT) rtl/lib/asap7/fakeregfile_128x64.v \
	  $(ELAB_FILE_OPT) $(RTL_SYN_F)

synth:
	@echo "== synth: $(TOP), $(RTL_SYN_F)"
	$(SYNTH_RUN)

pnr:
	@echo "== pnr: $(PNR_UNITS)"
	$(PNR_RUN)

# Synthesize again only when a design or constraint file is newer than the netlist
$(GATE_NETLIST): $(shell find rtl syn -type f)
	@echo "== synth: $(TOP) for the gate-level run"
	$(SYNTH_RUN)

gate: $(GATE_NETLIST)
	@echo "== gate: $(GATE_CASES) on $(GATE_NETLIST)"
	$(GATE_RUN)

mutants:
	@echo "== mutants: dv/mutants/mutants.tsv"
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --enabled dv/mutants/enabled.txt \
	  --build $(BUILD)/mutants --jobs $(JOBS) --formal-summary $(FORMAL_BUILD)/summary.txt \
	  --formal-timeout $(MUTANTS_FORMAL_TIMEOUT) \
	  --test-results $(BUILD)/test/results.txt \
	  $(if $(MUTANTS_ONLY),--only '$(MUTANTS_ONLY)')

include dv/model/model.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

clean:
	rm -rf $(BUILD)
