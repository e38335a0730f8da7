# Tool commands for the project Makefile

# Simulator: compile and run in one step
# Keep each run to one simulation thread and one build thread. The regression runs one case per core, and
# the default extra threads spent about 40% more CPU for the same result (top_rand_all seed 1).
SIM_RUN = poppy sim --stop-after-errors 20 --threads 1 --build-threads 1
SIM_TOP_OPT = --top
SIM_FILE_OPT = -F
SIM_CACHE_OPT = --cache
# Keep Poppy's fold. Some runs give the folded form up part-way and leave a .slow mark in the cache, after
# which that cache runs unfolded. The runner then sends the bench's later runs to a cache compiled without
# the fold, and the cases of sim_plain.txt run that way from the start.
SIM_PLAIN_ENV = POPPY_OFF=fold
SIM_PLAIN_CASES = tools/sim_plain.txt
SIM_CACHE_SPOILED = *.slow
SIM_RANDOM_START = --two-state=random:{seed} --two-state-module ard_ddrc

# Elaboration check: latches, loops, undriven and multiply driven nets are refused
ELAB_RUN = gatesyn lint --rules chip --no-latches --check-all
ELAB_TOP_OPT = --top
ELAB_FILE_OPT = -F
ELAB_BLACKBOX_OPT = --empty-blackboxes --ours

# Synthesis and pre-placement timing: tools/synth.py runs tools/synth.tcl and prints the figures
SYNTH_RUN = python3 tools/synth.py --top $(TOP) --files $(RTL_SYN_F) --sdc $(SYN_SDC) --libs $(SYN_LIBS) \
  --lefs $(SYN_LEFS) --dont-use $(SYN_DONT_USE) --units $(SYN_UNITS) --macro $(SYN_MACRO) \
  --threads $(SYN_THREADS) --out $(BUILD)/synth

# Layout and equivalence by unit: tools/pnr.py runs gatesyn, then the layout flow on laypnr, then eqcheck
PNR_LAYOUT_EXE = laypnr
PNR_RUN = python3 tools/pnr.py --units $(PNR_UNITS) --files $(RTL_SYN_F) --sdc $(PNR_SDC) --config $(PNR_CONFIG) \
  --report-tcl $(PNR_REPORT) --libs-wc $(SYN_LIBS) --libs-bc $(PNR_LIBS_BC) --lefs $(SYN_LEFS) \
  --dont-use $(SYN_DONT_USE) --flow-home $(FLOW_HOME) --layout-exe $(PNR_LAYOUT_EXE) \
  --feed-buffer $(PNR_FEED_BUFFER) --threads $(PNR_CORES) --parallel $(PNR_PARALLEL) \
  --cell-limit $(PNR_CELL_LIMIT) --out $(BUILD)/pnr

# Gate-level simulation: the netlist runs from unknown flops with the cell models' timing off
GATE_SIM = poppy sim --stop-after-errors 20 --threads 1 --build-threads 1 -nospecify --cache $(BUILD)/gate/simcache
GATE_RUN = python3 tools/gate_sim.py --sim '$(GATE_SIM)' --list $(TEST_LIST) --cases $(GATE_CASES) \
  --bench $(GATE_BENCH) --netlist $(GATE_NETLIST) --cells $(GATE_CELLS) --plusargs $(GATE_PLUSARGS) \
  --out $(BUILD)/gate
