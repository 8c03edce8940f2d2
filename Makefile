# Serenje-PKA build and test targets
BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
LARGE       = -GLANES=32 -GCONTEXTS=16 -GMAX_BITS=4096
SMALL       = -GLANES=8 -GCONTEXTS=4 -GMAX_BITS=2048
RTL_F       = rtl/sjp.f
CHECKERS    = $(wildcard dv/checkers/*.sv)

.PHONY: all lint test test-long elab synth clean tables vectors

all: lint test elab

# lint: Verilator -Wall and slang on each build, and Verible formatting of every RTL file
lint:
	$(VERILATOR) --lint-only -Wall -F rtl/sjp_large.f --top-module sjp_top
	$(VERILATOR) --lint-only -Wall -F rtl/sjp_small.f --top-module sjp_top
	slang -q -F rtl/sjp_large.f --top sjp_top
	slang -q -F rtl/sjp_small.f --top sjp_top
	@files=$$(grep -v '^[+-]' rtl/sjp.f | sed 's#^#rtl/#'); [ -n "$$files" ] || exit 1; \
	failed=0; for file in $$files; do verible-verilog-format --verify $$file || failed=1; done; \
	[ $$failed = 0 ] && echo "verible: every file of rtl/sjp.f is formatted"

# elab: Yosys reads the whole design, no latch, loop, undriven or multiply driven net
elab:
	bash scripts/elab.sh large $(LARGE)
	bash scripts/elab.sh small $(SMALL)

# test: every self-checking test of dv/tests.list, both builds, each writing its coverage data
test:
	JOBS=$(JOBS) bash scripts/run_tests.sh $(BUILD)

# test-long: the long runs of dv/tests_long.list, outside CI
test-long:
	JOBS=$(JOBS) bash scripts/run_tests.sh $(BUILD) . dv/tests_long.list

# coverage: the data of the last make test merged, at least 90% on rtl/ and every cover point
.PHONY: coverage
coverage:
	bash scripts/coverage.sh $(BUILD)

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

# mutants: every row of dv/mutants.tsv on its own copy, against its test, built from
# the objects of the models of the last make test
.PHONY: mutants
mutants:
	python3 scripts/mutants.py run --build $(BUILD) --jobs $(JOBS)

# formal: SymbiYosys on the context manager at CONTEXTS=2, LANES=8, MAX_BITS=2048.
# Every task must end PASS. One that fails or stays undecided fails the target,
# unless dv/known_failures.list names it as formal_<task>.
FORMAL_TASKS = banks states order progress arb
.PHONY: formal
formal:
	rm -rf $(BUILD)/formal && mkdir -p $(BUILD)/formal
	-sby -f -j $(JOBS) --prefix $(BUILD)/formal/ctxmgr dv/formal/sjp_ctxmgr.sby $(FORMAL_TASKS) \
	  > $(BUILD)/formal/sby.log 2>&1
	@failed=0; for task in $(FORMAL_TASKS); do \
	  result=$$(cat $(BUILD)/formal/ctxmgr_$$task/status 2> /dev/null || echo "NONE"); \
	  if [ "$${result%% *}" = PASS ]; then echo "PASS formal_$$task ($$result)"; \
	  elif grep -q "^formal_$$task *|" dv/known_failures.list; then echo "KNOWN formal_$$task ($$result)"; \
	  else echo "FAIL formal_$$task ($$result)"; failed=1; fi; \
	done; exit $$failed

# pnr: every unit of the layout plan through the flow to the final report at the
# large build's parameters, then checked from the reports. PNR_UNITS=sjp_lane
# lays out one unit alone.
PNR_UNITS ?= sjp_lane sjp_host sjp_axi_master sjp_keystore sjp_lane_tree sjp_lane_check \
  sjp_exp_job sjp_seq sjp_revconv sjp_keysetup sjp_fwdconv_engine sjp_ctxmgr
.PHONY: pnr
pnr:
	bash syn/pnr.sh $(BUILD)/pnr $(PNR_UNITS)

# netlist: the synthesized small build runs the top-level test rsa_public_1024 in
# Verilator and leaves reset with known control outputs in Icarus. It
# synthesizes the small build first when build/syn holds no netlist of it.
.PHONY: netlist
netlist:
	bash syn/netlist.sh $(BUILD)/netlist $(BUILD)/syn
