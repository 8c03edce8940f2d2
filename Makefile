# Serenje-PKA build and test targets
BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
VFLAGS      = --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
              -CFLAGS -O1 -j $(JOBS)
LARGE       = -GLANES=32 -GCONTEXTS=16 -GMAX_BITS=4096
SMALL       = -GLANES=8 -GCONTEXTS=4 -GMAX_BITS=2048
RTL_F       = rtl/sjp.f
CHECKERS    = $(wildcard dv/checkers/*.sv)

.PHONY: all lint test elab synth clean tables vectors

all: lint test elab

# lint: Verilator -Wall and slang on each build
lint:
	$(VERILATOR) --lint-only -Wall -F rtl/sjp_large.f --top-module sjp_top
	$(VERILATOR) --lint-only -Wall -F rtl/sjp_small.f --top-module sjp_top
	slang -q -F rtl/sjp_large.f --top sjp_top
	slang -q -F rtl/sjp_small.f --top sjp_top

# elab: Yosys reads the whole design, no latch, loop, undriven or multiply driven net
elab:
	bash scripts/elab.sh large $(LARGE)
	bash scripts/elab.sh small $(SMALL)

# test: every self-checking test on fixed seeds, both builds
test:
	bash scripts/run_tests.sh $(BUILD)

tables:
	python3 scripts/gen_moduli.py

vectors:
	python3 scripts/gen_vectors.py

clean:
	rm -rf $(BUILD)

# synth: the large build through synthesis, timed at the slow and fast corners
synth:
	bash syn/synth.sh sjp_top large $(BUILD)/syn

# synth-unit: one unit alone, for example make synth-unit TOP=sjp_lane SIZE=small
.PHONY: synth-unit
synth-unit:
	$(if $(TOP),,$(error synth-unit needs TOP=<module>))
	bash syn/synth.sh $(TOP) $(or $(SIZE),large) $(BUILD)/syn
