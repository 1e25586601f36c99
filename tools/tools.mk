# ============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# ============================================================================

# Simulation of one test folder. TEST names dv/tests/TEST, SEED the seed and
# SIM_FILES the file list. A test folder with a file "dut" naming a module
# starts that module from a random two-state value set by the seed.
SIM_FILES    ?= dv/tests/$(TEST)/files.f
SIM_DUT       = $(strip $(shell cat dv/tests/$(TEST)/dut 2>/dev/null))
SIM_RANDINIT  = $(if $(SIM_DUT),--two-state=random:$(SEED) --two-state-module $(SIM_DUT))
SIM_CMD       = poppy sim -f $(SIM_FILES) --top tb --seed $(SEED) $(SIM_RANDINIT) $(SIM_ARGS)

# Elaboration only, used to tell a mutant that does not build from one that
# a test kills
SIM_ELAB_CMD  = poppy elab -f $(SIM_FILES) --top tb

# Whole design read by synthesis: no latch, loop, undriven or multiply
# driven net
ELAB_CMD      = gatesyn lint --top amr_ofdm_rx --rules chip --no-latches -f rtl/common/macros.f -f rtl/amr_ofdm_rx.f

# Commands of this folder's tools that CI needs and no distribution package
# provides
TOOL_COMMANDS = poppy gatesyn
