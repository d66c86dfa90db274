# ============================================================================
# Makefile  Lint, simulation, synthesis and layout
# ============================================================================

include tools/tools.mk

PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
BUILD     ?= build
JOBS      ?= $(shell nproc)

FILELISTS := $(sort $(wildcard rtl/aud_*.f))
PRIM_TOPS := aud_ram_sp aud_ram_1r1w aud_fifo
WAIVERS   := $(wildcard rtl/lint/*.vlt)
MACRO_FILES := dv/macros/asap7_macro_models.sv

.PHONY: all lint test soak elab model formal synth budgets pnr gate mutants coverage clean

all: lint test elab

# ============================================================================
# Lint
# ============================================================================

# Each file list is linted with its own top (every primitive for
# aud_prims.f), once as simulated and once with RAMs mapped to macros.
lint:
	@test -n "$(FILELISTS)" || { echo "lint: no file lists in rtl/"; exit 1; }
	@status=0; for list in $(FILELISTS); do \
	  name=$$(basename $$list .f); \
	  tops=$$name; test $$name != aud_prims || tops="$(PRIM_TOPS)"; \
	  for top in $$tops; do \
	    echo "lint $$list $$top"; \
	    $(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) --top-module $$top -f $$list \
	      || status=1; \
	    $(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) --top-module $$top -DAUD_RAM_MACROS \
	      $(MACRO_FILES) -f $$list || status=1; \
	    $(SLANG) -q --error-limit 20 -Werror --top $$top -f $$list || status=1; \
	    $(SLANG) -q --error-limit 20 -Werror --top $$top -DAUD_RAM_MACROS $(MACRO_FILES) -f $$list \
	      || status=1; \
	  done; \
	done; exit $$status

# ============================================================================
# Simulation
# ============================================================================

# The runners of test, coverage, mutants and formal take their slots from the
# jobserver of make, so that make -j8 with several of these targets runs at
# most eight jobs in all. JOBS caps each target on its own.
test:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --out $(BUILD)/sim

# Long stress seeds of at least 100,000 descriptors each, kept out of the
# regression
SOAK_JOBS ?= 2

soak:
	AUD_SOAK=1 $(PYTHON) dv/run_tests.py -j $(SOAK_JOBS) --out $(BUILD)/soak -k '^top_soak_'

# Line and branch coverage of the same tests on Verilator, and the cover points.
# The long tests of COVERAGE_SKIP in dv/testlist.py are left out unless
# COVERAGE_ALL is set. Verilator runs some testbenches slower than the event
# simulator, so their time-outs are tripled.
# A failing test does not stop the merge, because its coverage up to the
# failure still counts, and make test judges it. Old coverage files are
# removed first so that a test that no longer writes one is caught.
COV_DIR  := $(BUILD)/coverage
COV_ALL  := $(if $(COVERAGE_ALL),--all)
COV_RUNS := $(BUILD)/sim-verilator

coverage:
	rm -rf $(COV_DIR)
	mkdir -p $(COV_DIR)/annotated
	test ! -d $(COV_RUNS) || find $(COV_RUNS) -name results.dat -delete
	-$(PYTHON) dv/run_tests.py -j $(JOBS) --out $(COV_RUNS) --simulator verilator --coverage \
	  $(COV_ALL) --timeout-scale 3 --report $(COV_DIR)/tests.json
	verilator_coverage --write $(COV_DIR)/merged.dat $$(find $(COV_RUNS) -name results.dat)
	verilator_coverage --write-info $(COV_DIR)/coverage.info --annotate $(COV_DIR)/annotated \
	  $(COV_DIR)/merged.dat
	$(PYTHON) dv/check_coverage.py --runs $(COV_RUNS) --report $(COV_DIR)/tests.json \
	  --merged $(COV_DIR)/merged.dat --lcov $(COV_DIR)/coverage.info --units $(COV_DIR)/units.txt $(COV_ALL)

# ============================================================================
# Structural check and synthesis
# ============================================================================

elab:
	$(ELAB_CMD)

# With no top given, both blocks are synthesized at full size, Aoudad-RX
# into its own folder
synth:
ifeq ($(origin SYNTH_TOP),command line)
	$(SYNTH_CMD)
	@$(SYNTH_SUMMARY)
	@cat $(SYNTH_DIR)/units.rpt
else
	$(MAKE) --no-print-directory synth SYNTH_TOP=aud_top
	$(MAKE) --no-print-directory synth SYNTH_TOP=aud_rx_top SYNTH_DIR=$(BUILD)/synth-rx
endif

# ============================================================================
# Layout
# ============================================================================

# Each unit is laid out alone at the reduced size of syn/README.rst, then its
# routed netlist is proved equal to its RTL and its GDS is checked by the
# platform's DRC deck.
PNR_UNITS := aud_ing aud_buf aud_rcp aud_atf aud_agg aud_bat aud_csr
PNR_SIZE  := AUD_N_STA=64 AUD_N_BLOCK=1024
PNR_DIR   := $(BUILD)/pnr
PNR_LEFS  := $(PNR_DIR)/lef

# Units run one after another, and the report check runs even when a unit
# failed, so that every figure is printed
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	$(PYTHON) syn/check_reports.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

# The platform's own KLayout deck checks the routed GDS of each unit, and the
# report check judges its marker database. syn/drc_deck.py writes the copy
# that runs, in tiles of the flat layout by default (syn/README.rst, 3.2), and
# stops the step when a line it edits is not found in the platform's deck.
KLAYOUT     ?= klayout
DRC_DECK    ?= $(PLATFORM_DIR)/drc/asap7.lydrc
DRC_MODE    ?= tiled
DRC_THREADS ?= 4
DRC_CMD      = rm -f $(LAYOUT_REPORTS)/6_drc.lyrdb && \
	$(PYTHON) syn/drc_deck.py --mode $(DRC_MODE) --threads $(DRC_THREADS) \
	  $(DRC_DECK) $(LAYOUT_DIR)/drc_deck.lydrc && \
	start=$$(date +%s) && \
	{ $(KLAYOUT) -zz -rd in_gds=$(LAYOUT_RESULTS)/6_final.gds \
	  -rd report_file=$(LAYOUT_REPORTS)/6_drc.lyrdb -r $(abspath $(LAYOUT_DIR))/drc_deck.lydrc \
	  > $(LAYOUT_DIR)/drc.log 2>&1 || { tail -20 $(LAYOUT_DIR)/drc.log; exit 1; }; } && \
	echo "DRC deck: $$(( $$(date +%s) - start )) s, log $(LAYOUT_DIR)/drc.log"

$(PNR_LEFS)/views.done: syn/macro_views.py
	$(PYTHON) syn/macro_views.py $(PLATFORM_DIR)/lef $(PNR_LEFS)
	touch $@

pnr-%: LAYOUT_UNIT    = $*
pnr-%: LAYOUT_SIZE    = $(PNR_SIZE)
pnr-%: LAYOUT_VARIABLES = AUD_UNIT=$* AUD_SIZE="$(PNR_SIZE)" \
	AUD_MACRO_LEF_DIR=$(abspath $(PNR_LEFS)) SDC_FILE=$(abspath $(PNR_DIR)/$*/constraints.sdc)
pnr-%: LAYOUT_SDC     = $(PNR_DIR)/$*/constraints.sdc
pnr-%: LAYOUT_INPUTS  = $(LAYOUT_SDC) syn/config.mk $(filter-out syn/port_times.tcl,$(wildcard syn/*.tcl)) \
	$(LAYOUT_HOOKS) \
	$(wildcard $(PNR_LEFS)/*.lef)
pnr-%: LAYOUT_DIR     = $(PNR_DIR)/$*
pnr-%: LAYOUT_REPORTS = $(abspath $(PNR_DIR)/$*)/reports/asap7/$*/base
pnr-%: LAYOUT_NETLIST = $(PNR_DIR)/$*/synth/$*.v
pnr-%: EQUIV_DIR      = $(PNR_DIR)/$*/equiv
pnr-%: SYNTH_STAGES   = $(abspath $(PNR_DIR)/$*/stages)
pnr-%: $(PNR_LEFS)/views.done
	mkdir -p $(LAYOUT_DIR) && cat syn/aud_top.sdc syn/ports/$*.sdc > $(LAYOUT_SDC).new
	cmp -s $(LAYOUT_SDC).new $(LAYOUT_SDC) || cp $(LAYOUT_SDC).new $(LAYOUT_SDC)
	$(MAKE) --no-print-directory synth SYNTH_TOP=$* SYNTH_DIR=$(PNR_DIR)/$*/synth \
	  SYNTH_DEFINES="$(PNR_SIZE)" SYNTH_STAGES=$(SYNTH_STAGES) SYNTH_SDC=$(LAYOUT_SDC)
	$(LAYOUT_CMD)
	$(EQUIV_CMD)

# The deck alone, on the GDS of the last layout of the unit
drc-%: LAYOUT_UNIT    = $*
drc-%: LAYOUT_DIR     = $(PNR_DIR)/$*
drc-%: LAYOUT_REPORTS = $(abspath $(PNR_DIR)/$*)/reports/asap7/$*/base
drc-%:
	test -f $(LAYOUT_RESULTS)/6_final.gds
	$(DRC_CMD)
	$(PYTHON) syn/check_reports.py --deck $(PNR_DIR) $*

# The port delays of every unit come from the whole block, synthesized at
# the layout size with the ports of the units kept and timed as one design.
# They are written into syn/ports, which is committed.
BUDGET_DIR := $(BUILD)/budgets
OPENROAD   ?= openroad

budgets:
	$(MAKE) --no-print-directory synth SYNTH_TOP=aud_top SYNTH_HIER=1 \
	  SYNTH_DIR=$(BUDGET_DIR)/synth SYNTH_DEFINES="$(PNR_SIZE)"
	AUD_NETLIST=$(BUDGET_DIR)/synth/aud_top.v AUD_TOP=aud_top AUD_SDC=syn/aud_top.sdc \
	  AUD_PLATFORM=$(PLATFORM_DIR) AUD_UNITS="$(PNR_UNITS)" \
	  AUD_PORT_TIMES=$(BUDGET_DIR)/port_times.rpt AUD_PATHS=$(BUDGET_DIR)/paths.rpt \
	  $(OPENROAD) -no_init -threads $(JOBS) -exit syn/port_times.tcl \
	  > $(BUDGET_DIR)/timing.log 2>&1 || { tail -20 $(BUDGET_DIR)/timing.log; exit 1; }
	$(PYTHON) syn/port_budgets.py $(BUDGET_DIR)/port_times.rpt syn/ports $(PNR_UNITS)

# ============================================================================
# Gate-level smoke tests
# ============================================================================

# The X check runs its own small testbench on the netlist at the layout size.
# top_smoke runs the cocotb testbench on the full-size netlist of make synth,
# because the testbench packs the records at full size. Each netlist is
# synthesized again only when it is missing or older than its inputs.
SYNTH_INPUTS := $(shell cat rtl/aud_top.f) rtl/aud_top.f syn/aud_top.sdc $(SYNTH_SCRIPT)

GATE_DIR     := $(BUILD)/gate
GATE_SIZE    := $(PNR_SIZE)
GATE_NETLIST := $(GATE_DIR)/synth/aud_top.v
GATE_TB      := dv/gate/tb_gate_smoke.sv

FULL_NETLIST := $(BUILD)/synth/aud_top.v
GATE_TOP_DIR := $(GATE_DIR)/top
GATE_TOP_F   := dv/gate/tb_aud_top_gate.f
GATE_TOP_MOD := top.test_top_smoke

$(GATE_NETLIST): $(SYNTH_INPUTS)
	$(MAKE) --no-print-directory synth SYNTH_TOP=aud_top SYNTH_DIR=$(GATE_DIR)/synth \
	  SYNTH_DEFINES="$(GATE_SIZE)"

$(FULL_NETLIST): $(SYNTH_INPUTS)
	$(MAKE) --no-print-directory synth SYNTH_TOP=aud_top SYNTH_DIR=$(BUILD)/synth SYNTH_DEFINES=

# Both checks run even when the first fails
gate: $(GATE_NETLIST) $(FULL_NETLIST)
	@status=0; \
	$(GATE_X_CMD) || status=1; \
	$(GATE_TOP_CMD) || status=1; \
	exit $$status

# ============================================================================
# Protocol models and mutants
# ============================================================================

model:
	model/run

mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS) --out $(BUILD)/mutants

# ============================================================================
# Formal proofs
# ============================================================================

formal:
	FORMAL_BUILD=$(abspath $(BUILD))/formal formal/run

clean:
	rm -rf $(BUILD)
