# ============================================================================
# tools.mk  Commands of the team's simulator, synthesis and layout tools
# ============================================================================

# Simulator: one call compiles and runs a test. Fields in braces are filled by
# scripts/run_tests.py for each test.
SIM_TEAM_CMD      ?= poppy sim {files} --top {top} --seed {seed} {params} {init} {plusargs}
SIM_TEAM_INIT     ?= --two-state=random:{seed} --two-state-module {dut}
export SIM_TEAM_CMD SIM_TEAM_INIT

# Synthesis lint of the whole design: no latch, loop, undriven or multiply
# driven net. The clock-gate wrapper is a cell, not logic to check, and the
# RAM macro models are read as trusted files.
ELAB_CMD          ?= gatesyn lint --rules chip --no-latches --blackbox hw_clk_gate \
                     --ours dv/models/fakeram7_64x256.sv

.PHONY: elab
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for build in $(BUILDS); do \
	  echo "elab: $$build"; \
	  $(ELAB_CMD) --top hw_top $(PARAMS_$$build) -f rtl/hw_top.f \
	    > $(BUILD)/elab/$$build.log 2>&1 || { cat $(BUILD)/elab/$$build.log; exit 1; }; \
	  tail -n 3 $(BUILD)/elab/$$build.log; \
	done

# Synthesis and timing at the slow corner: parameters as -GNAME=VALUE, kept
# units as -u UNIT, then top, file list, constraints and output folder.
SYNTH_CMD         ?= tools/synth_block.sh
