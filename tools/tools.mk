# ============================================================================
# tools.mk  Commands of the team's simulator, synthesis and layout tools
# ============================================================================

# Simulator: one call compiles and runs a test. Fields in braces are filled by
# scripts/run_tests.py for each test. The compiled image is kept in one cache
# folder a build and rebuilt only when a source changes. Compile threads are
# capped as the run's, because more only spin on a shared machine.
SIM_TEAM_CMD      ?= poppy sim --threads {threads} --build-threads {threads} --cache {cache} \
                     {files} --top {top} --seed {seed} {params} {init} {plusargs}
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

# Layout of one unit: synthesis, then the stock ASAP7 flow with the layout
# tool, then equivalence of the routed netlist and the RTL.
PNR_CMD           ?= tools/pnr_unit.sh

# Gate-level test: the small build synthesized whole, simulated from unknown
# state with the PDK's cell models and no timing
GATE_CELL_DIR     ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS        := $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
                     asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
                     asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_SIM_CMD      ?= poppy sim --threads 2 -nospecify --seed 1 --top tb_gate

.PHONY: gate
gate:
	$(SYNTH_CMD) hw_top rtl/hw_top.f syn/hw_top.sdc $(BUILD)/gate/synth
	@mkdir -p $(BUILD)/gate/sim
	cd $(BUILD)/gate/sim && $(GATE_SIM_CMD) $(GATE_CELLS) \
	  +incdir+$(HW_ROOT)/rtl/include $(HW_ROOT)/rtl/pkg/hw_pkg.sv $(HW_ROOT)/rtl/pkg/hw_reg_pkg.sv \
	  $(HW_ROOT)/$(BUILD)/gate/synth/hw_top.v -f $(HW_ROOT)/dv/models/macros.f \
	  -f $(HW_ROOT)/dv/ref/ref.f -f $(HW_ROOT)/dv/bfm/bfm.f -f $(HW_ROOT)/dv/models/models.f \
	  -f $(HW_ROOT)/dv/gate/tb_gate.f > gate.log 2>&1 || { tail -n 20 gate.log; exit 1; }
	@grep -q '^PASS gate' $(BUILD)/gate/sim/gate.log || { tail -n 20 $(BUILD)/gate/sim/gate.log; exit 1; }
	@grep -v warning $(BUILD)/gate/sim/gate.log | tail -n 3
