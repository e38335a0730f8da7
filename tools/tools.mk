# Tool commands for the project Makefile

# Simulator: compile and run in one step
SIM_RUN = poppy sim --stop-after-errors 20
SIM_TOP_OPT = --top
SIM_FILE_OPT = -F
SIM_CACHE_OPT = --cache
SIM_RANDOM_START = --two-state=random:{seed} --two-state-module ard_ddrc

# Elaboration check: latches, loops, undriven and multiply driven nets are refused
ELAB_RUN = gatesyn lint --rules chip --no-latches --check-all
ELAB_TOP_OPT = --top
ELAB_FILE_OPT = -F
ELAB_BLACKBOX_OPT = --empty-blackboxes --ours
