# Tychy-PTA build and test entry points

include tools/tools.mk
include tools/synth.mk

RTL_F     := rtl/ty_pta.f
BUILD     := build
VARIANTS  := 1_1 1_0 0_1 0_0
bias_of    = $(word 1,$(subst _, ,$(1)))
radius_of  = $(word 2,$(subst _, ,$(1)))
JOBS      ?= $(shell nproc)

.PHONY: all lint test elab test-model test-unit test-top formal mutants coverage clean

all: lint test elab

# Lint every shipped build: BIAS_EN and RADIUS_EN in all four combinations
lint: $(addprefix lint-,$(VARIANTS))

lint-%:
	@echo "lint BIAS_EN=$(call bias_of,$*) RADIUS_EN=$(call radius_of,$*)"
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f $(RTL_F) --top-module ty_pta_top \
	  -GBIAS_EN=$(call bias_of,$*) -GRADIUS_EN=$(call radius_of,$*)
	$(SLANG) -q -f $(RTL_F) --top ty_pta_top \
	  -G BIAS_EN=$(call bias_of,$*) -G RADIUS_EN=$(call radius_of,$*)

# Model self-tests, unit and top-level tests
test: test-model test-unit test-top

test-model:
	python3 -m unittest dv.model.test_model dv.model.test_reset

test-unit:
	python3 dv/unit/run_units.py -j $(JOBS)

test-top:
	python3 dv/run_tests.py -j $(JOBS)

# Whole design read by synthesis: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(VARIANTS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(ELAB) $(ELAB_MACRO_ARGS) -G BIAS_EN=$(call bias_of,$*) -G RADIUS_EN=$(call radius_of,$*) -f $(RTL_F)

# Formal proofs and the simulation of their harnesses
formal:
	python3 dv/formal/run_formal.py -j $(JOBS)
	python3 dv/mutants/run_proofs.py

# Line and branch coverage of the RTL over the unit and top-level tests, and the cover points
coverage:
	VERILATOR=$(VERILATOR) python3 dv/coverage/run_coverage.py -j $(JOBS)

# One-line RTL faults, each applied to a copy and run against its test
mutants:
	python3 dv/mutants/run_mutants.py -j $(JOBS)

clean:
	rm -rf $(BUILD)

# Synthesis and timing of one unit (UNIT=ty_build) or the whole design at the slow corner
UNIT      ?= ty_pta_top
SYNTH_F   ?= $(if $(filter ty_pta_top,$(UNIT)),$(RTL_F),rtl/$(UNIT:ty_%=%)/$(UNIT).f)
SYNTH_DIR := $(BUILD)/synth/$(UNIT)
PNR_DIR   := $(SYNTH_DIR)/pnr

.PHONY: synth equiv pnr

synth:
	$(call SYNTH_RUN,$(UNIT),$(SYNTH_F),syn/ty_pta.sdc,$(SYNTH_DIR),$(SYNTH_PARAMS))

# Synthesized netlist against its RTL
equiv: synth
	$(call EQUIV_RUN,$(UNIT),$(SYNTH_DIR)/$(UNIT).v,$(SYNTH_DIR)/stages,$(SYNTH_DIR)/equiv,$(SYNTH_F))

# Layout of one unit to GDS, then the routed netlist against its RTL
pnr: synth
	$(call PNR_RUN,$(UNIT),$(SYNTH_DIR)/$(UNIT).v,$(PNR_DIR),finish)
	$(call EQUIV_RUN,$(UNIT),$(call PNR_NETLIST,$(UNIT),$(PNR_DIR)),$(SYNTH_DIR)/stages,$(PNR_DIR)/equiv,$(SYNTH_F))

# Gate-level runs of the whole design's synthesized netlist, outside CI. Both take the
# netlist that make synth left and fail when there is none.
GATE_NETLIST := $(BUILD)/synth/ty_pta_top/ty_pta_top.v
GATE_TEST    ?= attn_k8_single_page
GATE_TIMEOUT ?= 3600

.PHONY: gate-test gate-reset

# One top-level test on the netlist from unknown values, checked against the model
gate-test:
	@test -f $(GATE_NETLIST) || { echo "gate-test: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	python3 dv/run_tests.py --netlist $(GATE_NETLIST) --timeout $(GATE_TIMEOUT) -k '^$(GATE_TEST)$$'

# Reset of the netlist from unknown values: every control output known and low in reset,
# known on leaving it, and a register read answered
gate-reset:
	@test -f $(GATE_NETLIST) || { echo "gate-reset: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(BUILD)/gate/reset
	{ $(SIM_RUN) --cell-models dv/gate/tb_gate_reset.f tb_gate_reset 1 $(GATE_NETLIST) 2>&1; \
	  echo $$? > $(BUILD)/gate/reset/exit_code; } | tee $(BUILD)/gate/reset/sim.log
	test "$$(cat $(BUILD)/gate/reset/exit_code)" = 0
	grep -q '^tb_gate_reset: PASS' $(BUILD)/gate/reset/sim.log
