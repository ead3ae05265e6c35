# Tychy-PTA build and test entry points

include tools/tools.mk

RTL_F     := rtl/ty_pta.f
BUILD     := build
VARIANTS  := 1_1 1_0 0_1 0_0
bias_of    = $(word 1,$(subst _, ,$(1)))
radius_of  = $(word 2,$(subst _, ,$(1)))
JOBS      ?= $(shell nproc)

.PHONY: all lint test elab test-unit test-top clean

all: lint test elab

# Lint every shipped build: BIAS_EN and RADIUS_EN in all four combinations
lint: $(addprefix lint-,$(VARIANTS))

lint-%:
	@echo "lint BIAS_EN=$(call bias_of,$*) RADIUS_EN=$(call radius_of,$*)"
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f $(RTL_F) --top-module ty_pta_top \
	  -GBIAS_EN=$(call bias_of,$*) -GRADIUS_EN=$(call radius_of,$*)
	$(SLANG) -q -f $(RTL_F) --top ty_pta_top \
	  -G BIAS_EN=$(call bias_of,$*) -G RADIUS_EN=$(call radius_of,$*)

# Unit and top-level tests
test: test-unit test-top

test-unit:
	python3 dv/unit/run_units.py -j $(JOBS)

test-top:
	python3 dv/run_tests.py -j $(JOBS)

# Whole design read by synthesis: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(VARIANTS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(ELAB) -G BIAS_EN=$(call bias_of,$*) -G RADIUS_EN=$(call radius_of,$*) -f $(RTL_F)

clean:
	rm -rf $(BUILD)
