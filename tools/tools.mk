# ============================================================================
# tools.mk  Commands of the simulator, synthesis, layout and proof tools
# ============================================================================

TOOLS_DIR    := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

POPPY        ?= poppy
GATESYN      ?= gatesyn
LAYPNR       ?= laypnr
EQCHECK      ?= eqcheck

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7

# Simulation driver used by dv/run_tests.py
export SIM_DRIVER := $(abspath $(TOOLS_DIR)/sim)

# Structural check of the whole design: no latch, loop, undriven or
# multiply driven net. The second pass checks the macro mapping of the RAM
# wrappers, with the macros left as black boxes.
MACRO_MODELS := dv/macros/asap7_macro_models.sv
MACRO_NAMES  := $(shell sed -n 's/^module \(fake[a-z0-9_]*\).*/\1/p' $(MACRO_MODELS))
ELAB_TOPS    ?= aud_top aud_rx_top
ELAB_FLAGS   := --rules chip --no-latches
ELAB_CMD      = status=0; for top in $(ELAB_TOPS); do \
	echo "elab $$top"; \
	$(GATESYN) lint --top $$top $(ELAB_FLAGS) -f rtl/$$top.f || status=1; \
	$(GATESYN) lint --top $$top $(ELAB_FLAGS) -DAUD_RAM_MACROS --ours $(MACRO_MODELS) \
	$(addprefix --blackbox ,$(MACRO_NAMES)) -f rtl/$$top.f || status=1; \
	done; exit $$status

# Full-size synthesis at the slow corner with RAMs mapped to macros, flat
# and at high effort. A unit can be built alone with SYNTH_TOP=aud_<unit>,
# from rtl/aud_<unit>.f. SYNTH_HIER=1 keeps the ports of every unit, for a
# per-unit estimate and for equivalence checks unit by unit.
SYNTH_TOP    ?= aud_top
SYNTH_DIR    ?= $(BUILD)/synth
SYNTH_EFFORT ?= high
SYNTH_HIER   ?= 0
SYNTH_UNITS  := aud_ing aud_buf aud_rcp aud_atf aud_agg aud_bat aud_csr
SYNTH_KEEP   ?= $(if $(filter 1,$(SYNTH_HIER)),$(if $(filter aud_top,$(SYNTH_TOP)),$(foreach \
	unit,$(SYNTH_UNITS),$(if $(wildcard rtl/$(unit).sv),$(unit)))))
SYNTH_STAGES ?=
SYNTH_SDC    ?= syn/aud_top.sdc
SYNTH_SCRIPT := $(TOOLS_DIR)/synth.tcl
SYNTH_CMD     = test -n "$(FLOW_HOME)" && mkdir -p $(SYNTH_DIR) && \
	{ SYNTH_THREADS=$(JOBS) SYNTH_KEEP="$(SYNTH_KEEP)" SYNTH_EFFORT=$(SYNTH_EFFORT) \
	SYNTH_STAGES=$(SYNTH_STAGES) \
	$(GATESYN) $(SYNTH_SCRIPT) $(SYNTH_DIR) $(SYNTH_TOP) rtl/$(SYNTH_TOP).f \
	$(SYNTH_SDC) $(PLATFORM_DIR) > $(SYNTH_DIR)/synth.log 2>&1 || \
	{ grep -h ERROR $(SYNTH_DIR)/synth.log; exit 1; }; }

# Whole-design estimate: cells, area, slack and the latest path
SYNTH_SUMMARY = grep -h 'FLOW-04[0-6]' $(SYNTH_DIR)/synth.log

# ============================================================================
# Layout
# ============================================================================

# The stock flow runs with the router as its OpenROAD binary. The synthesized
# netlist and the constraints are copied in as the flow's own synthesis
# results, with their times kept, and -o stops make from building them again.
# Because -o also hides a newer netlist, every earlier result is removed
# when the checksum of the layout inputs has changed, and a stopped run
# resumes only on the same inputs. The final report sources the router's
# wiring check from LAYOUT_HOOKS.
LAYOUT_CORES   ?= 4
LAYOUT_TARGET  ?= finish
LAYOUT_SDC     ?= syn/aud_top.sdc
LAYOUT_HOOKS   := $(TOOLS_DIR)/wiring.tcl
LAYOUT_RESULTS  = $(abspath $(LAYOUT_DIR))/results/asap7/$(LAYOUT_UNIT)/base
LAYOUT_CMD      = test -n "$(FLOW_HOME)" && mkdir -p $(LAYOUT_DIR) && \
	cat $(LAYOUT_NETLIST) $(LAYOUT_INPUTS) | md5sum > $(LAYOUT_DIR)/inputs.new && \
	{ cmp -s $(LAYOUT_DIR)/inputs.new $(LAYOUT_DIR)/inputs.md5 || \
	  rm -rf $(addprefix $(LAYOUT_DIR)/,logs objects reports results); } && \
	mv $(LAYOUT_DIR)/inputs.new $(LAYOUT_DIR)/inputs.md5 && mkdir -p $(LAYOUT_RESULTS) && \
	cp -p $(LAYOUT_NETLIST) $(LAYOUT_RESULTS)/1_2_yosys.v && \
	cp -p $(LAYOUT_SDC) $(LAYOUT_RESULTS)/1_2_yosys.sdc && \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  -o $(LAYOUT_RESULTS)/1_2_yosys.v -o $(LAYOUT_RESULTS)/1_2_yosys.sdc \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(LAYOUT_DIR)) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(LAYOUT_CORES) $(LAYOUT_VARIABLES) \
	  AUD_WIRING_TCL=$(abspath $(LAYOUT_HOOKS)) \
	  SYNTH_NETLIST_FILES=$(abspath $(LAYOUT_NETLIST)) $(LAYOUT_TARGET) \
	  > $(LAYOUT_DIR)/flow.log 2>&1 || { tail -20 $(LAYOUT_DIR)/flow.log; exit 1; }

# ============================================================================
# Equivalence
# ============================================================================

# Routed netlist against the RTL of the same unit and size, guided by the
# stages of its synthesis
EQUIV_CMD       = $(TOOLS_DIR)/equiv $(LAYOUT_UNIT) $(LAYOUT_RESULTS)/6_final.v \
	$(SYNTH_STAGES) $(EQUIV_DIR) $(PLATFORM_DIR) $(LAYOUT_SIZE)

# ============================================================================
# Gate-level simulation
# ============================================================================

# Four-state runs from unknown values with the PDK cell models and no timing.
# Each check prints one PASS or FAIL line with its time. The X check needs
# the pass line as well as a zero exit, so that a run cut short fails.
CELL_MODELS   = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) \
	$(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_VERDICT  = printf '%s  %-32s %7.1f s  %s\n'

GATE_X_CMD    = start=$$(date +%s); test -n "$(FLOW_HOME)" && \
	$(POPPY) sim -nospecify $(addprefix +define+,$(GATE_SIZE)) $(CELL_MODELS) $(MACRO_MODELS) \
	  rtl/aud_pkg.sv $(GATE_NETLIST) $(GATE_TB) --top $(basename $(notdir $(GATE_TB))) \
	  --seed 1 > $(GATE_DIR)/sim.log 2>&1 && grep -q '^PASS' $(GATE_DIR)/sim.log; \
	result=$$?; elapsed=$$(( $$(date +%s) - start )); \
	if [ $$result -eq 0 ]; then \
	  $(GATE_VERDICT) PASS gate_x_check $$elapsed "control outputs known after reset"; \
	else \
	  $(GATE_VERDICT) FAIL gate_x_check $$elapsed "see $(GATE_DIR)/sim.log"; \
	  grep -E '^(ERROR|FATAL)' $(GATE_DIR)/sim.log | head -5; false; \
	fi

# top_smoke through the cocotb driver, which fails the run on a failed test
# or on none at all
GATE_TOP_CMD  = { $(SIM_DRIVER) build --dir $(GATE_TOP_DIR) --top tb_aud_top --netlist -f $(GATE_TOP_F) \
	  $(addprefix --source ,$(CELL_MODELS) $(MACRO_MODELS) $(FULL_NETLIST)) || \
	  { $(GATE_VERDICT) FAIL gate_top_smoke 0 "build failed, see $(GATE_TOP_DIR)/build.log"; \
	  false; }; } && \
	$(SIM_DRIVER) run --dir $(GATE_TOP_DIR) --modules $(GATE_TOP_MOD) \
	  --results $(GATE_TOP_DIR)/results.xml --log $(GATE_TOP_DIR)/sim.log --check gate_top_smoke
