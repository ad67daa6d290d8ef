# commands of the simulator, synthesis, layout and equivalence tools

SIM_RUN := tools/sim.sh
SIM_VERSION_CMD := poppy --version

SYNTH_BIN := gatesyn
SYNTH_VERSION_CMD := gatesyn --version

# design read, no latch, loop, undriven or multiply driven net
# $(1): top, $(2): file list, $(3): parameter words
ELAB_CMD = $(SYNTH_BIN) lint --top $(1) --rules chip --no-latches --check-all -I rtl -f $(2) $(3)
ELAB_PARAM = -G $(1)
