# ============================================================================
# gate.mk : simulator commands of the gate-level runs
# ============================================================================

# The synthesized netlist of UNIT (build/synth/UNIT, from make synth) runs
# with the kit's cell models and the macro models, four-state and without
# timing. GATE_TEST names the top-level test folder that gate-sim runs.
GATE_TEST      ?= top_smoke
GATE_NETLIST    = $(BUILD)/synth/$(UNIT)/$(UNIT).v
GATE_DIR        = $(BUILD)/gate/$(UNIT)
GATE_CELL_DIR   = $(ASAP7_DIR)/verilog/stdcell
GATE_CELLS      = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_SIM        = poppy sim -nospecify $(GATE_CELLS) $(GATE_NETLIST)

# $(1) is the log, $(2) the simulator arguments. The log ends with the wall
# time. A missing netlist, a failed run or a log without the pass line fails.
gate_run        = mkdir -p $(GATE_DIR) && \
                  test -s $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST): run make synth"; exit 1; }; \
                  start=$$(date +%s); \
                  $(GATE_SIM) $(2) > $(1) 2>&1; \
                  status=$$?; \
                  echo "wall time: $$(( $$(date +%s) - start )) s" >> $(1); \
                  grep -E '^(summary|wall time)|known in|unknown in|TEST (PASSED|FAILED)' $(1); \
                  [ $$status -eq 0 ] && grep -q 'TEST PASSED' $(1)

GATE_SIM_CMD    = $(call gate_run,$(GATE_DIR)/$(GATE_TEST).$(SEED).log,\
                    -f dv/gate/top.f +define+AMR_TB_NETLIST dv/tests/$(GATE_TEST)/test.sv dv/tb/tb.sv --top tb --seed $(SEED))

# No random start: every register and memory word begins unknown.
GATE_XSTART_CMD = $(call gate_run,$(GATE_DIR)/xstart.log,\
                    -f dv/gate/xstart.f --top tb_xstart)
