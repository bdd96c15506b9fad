BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)
# Time-outs count processor seconds of each process, and the wall clock
# allows four times as much. The conversion of the reduced top-level
# testbench alone took over 40 processor minutes in Verilator.
TEST_TIMEOUT ?= 1200
BUILD_TIMEOUT ?= 7200
TOP = esn_acl

include tools/tools.mk

# SOURCES
BUILDS = full small dual dual_small
FILELIST_full = rtl/esn_acl.f
FILELIST_small = rtl/esn_acl_small.f
FILELIST_dual = rtl/esn_acl_dual.f
FILELIST_dual_small = rtl/esn_acl_dual_small.f
MACRO_LIST = rtl/mem/sim/models.f
MACRO_MODELS = $(shell grep -v -E '^\s*(//|\#|$$)' $(MACRO_LIST))
MACRO_NAMES = $(if $(MACRO_MODELS),$(shell sed -n 's/^\s*module\s\+\(fakeram[A-Za-z0-9_]*\).*/\1/p' $(MACRO_MODELS)))
WAIVERS = $(sort $(wildcard rtl/lint/*.vlt))

# ASAP7 SLOW CORNER
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
SYNTH_LIBS = $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
             $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
             $(sort $(wildcard $(LIB_DIR)/fakeram*.lib))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
NUM_RULES = 1024

# AREA AND TIMING
# Table bits are the macros and the flop groups that syn/table_registers.list
# names, in every unit but the action store and counters.
AREA_EXCLUDE = u_action
AREA_LIMIT = 8500
AREA_GROUPS = syn/table_registers.list
FLOP_ARRAY = */g_flops.u_flops/mem_q
TIMING_WORST = 20
TIMING_SLACK_LIMIT = 150

MUTANTS ?= dv/mutants/mutants.tsv
MUTANT_WAIVERS ?= dv/mutants/waivers.list
MUTANT_PROOFS ?= dv/mutants/equivalent.list
MUTANT_TIMEOUT ?= 300

export SIM_RUN SIM_CHECK

.PHONY: all ci lint test test-run test-report test-full elab synth mutants check-tools versions clean
.PHONY: $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build) elab-$(build))

all: lint test elab

# CI
# The test run, which serves both the test and the coverage reports, starts
# together with the other checks so that its long simulator runs and model
# builds overlap them. The lint of the full-size builds runs on one core for
# minutes, so it starts next, beside the model builds, and does not end the
# run alone on a core. The first failure does not stop the rest, and the test
# report closes the output.
LINT_FULL_SIZE = lint-verilator-dual lint-verilator-full

ci:
	@status=0; start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target test-run $(LINT_FULL_SIZE) mutants formal elab lint || status=1; \
	echo "ci: test run, mutants, formal, elab and lint took $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	$(MAKE) --no-print-directory test-report || status=1; \
	echo "ci: $$(( $$(date +%s) - start )) s in all on $$(nproc) cores, JOBS=$(JOBS)"; \
	exit $$status

# LINT
lint: $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build))

$(BUILDS:%=lint-verilator-%): lint-verilator-%:
	verilator --lint-only -Wall $(WAIVERS) -f $(MACRO_LIST) -f $(FILELIST_$*) --top-module $(TOP)

$(BUILDS:%=lint-slang-%): lint-slang-%:
	slang -q -Werror --error-limit 0 -f $(MACRO_LIST) -f $(FILELIST_$*) --top $(TOP)

# TEST
# One run builds every Verilator model it needs once, with coverage, and runs
# every test of its tier once. The landing tier is what CI runs, and its
# results and coverage data in $(TEST_RUNS) serve both reports. The full tier
# runs every test wherever the test list lets it run, in its own folder.
# The full-size model counts cover points but no lines or branches, which
# shortens its build and its run. The only lines that it alone elaborates
# are the read select of memories split into quarters, which full_short
# runs without counting them.
TEST_RUNS = $(BUILD)/test
TEST_FULL_RUNS = $(BUILD)/test-full
NO_LINE_COVERAGE = dv/tb/tb_full.f
RUN_TESTS_ALL = $(PYTHON) dv/run_tests.py --list dv/tests.list --known dv/known_failing.list \
  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) \
  $(NO_LINE_COVERAGE:%=--no-line-coverage %)
RUN_TESTS = $(RUN_TESTS_ALL) --tier landing --out $(TEST_RUNS)
RUN_TESTS_FULL = $(RUN_TESTS_ALL) --tier full --out $(TEST_FULL_RUNS)

test:
	$(RUN_TESTS)

test-run:
	$(RUN_TESTS)

test-report:
	@$(RUN_TESTS) --report-only

# The coverage report of the full run goes to its own folder as well.
test-full:
	@status=0; start=$$(date +%s); \
	$(RUN_TESTS_FULL) || status=1; \
	$(COVERAGE_FULL_REPORT) || status=1; \
	echo "test-full: $$(( $$(date +%s) - start )) s on $$(nproc) cores, JOBS=$(JOBS)"; \
	exit $$status

# ELAB
elab: $(foreach build,$(BUILDS),elab-$(build))

$(BUILDS:%=elab-%): elab-%:
	@test -n "$(MACRO_MODELS)" || { echo "elab: no macro models in $(MACRO_LIST)"; exit 1; }
	$(ELAB_CHECK) --top $(TOP) $(ELAB_MACROS) -f $(FILELIST_$*)

# SYNTH
# The single-lane build is held to the area limit, and the table-bit count
# fails the target when its figure is over it. The timing summary is printed
# first, so it shows either way. The dual-lane build holds a copy of every
# table that keys read from a macro, and its figure is reported beside the
# single-lane one with no limit of its own.
SYNTH_BUILDS = full dual
SYNTH_DIR_full = $(BUILD)/synth
SYNTH_DIR_dual = $(BUILD)/synth-dual
AREA_LIMIT_full = --limit $(AREA_LIMIT)
AREA_LIMIT_dual =

.PHONY: $(SYNTH_BUILDS:%=synth-%)

synth:
	@status=0; \
	for build in $(SYNTH_BUILDS); do $(MAKE) --no-print-directory synth-$$build || status=1; done; \
	for build in $(SYNTH_BUILDS); do \
	  echo "synth: $$build build"; grep -E '^(table_bits_per_rule|limit_per_rule)' $(BUILD)/synth$$(test $$build = full || echo -$$build)/area.txt || status=1; \
	done; exit $$status

$(SYNTH_BUILDS:%=synth-%): synth-%:
	@test -n "$(wildcard $(LIB_DIR)/fakeram*.lib)" || { echo "synth: no macro libraries in $(LIB_DIR)"; exit 1; }
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_WORST=$(TIMING_WORST) SYNTH_SLACK_LIMIT=$(TIMING_SLACK_LIMIT) \
	  $(SYNTH) $(SYNTH_DIR_$*) $(TOP) $(FILELIST_$*) syn/esn_acl.sdc
	@cat $(SYNTH_DIR_$*)/timing.txt
	$(PYTHON) syn/table_bits.py $(SYNTH_DIR_$*)/$(TOP).v --top $(TOP) $(SYNTH_LIBS:%=--lib %) \
	  --groups $(AREA_GROUPS) --flop-array '$(FLOP_ARRAY)' --exclude $(AREA_EXCLUDE) \
	  --rules $(NUM_RULES) $(AREA_LIMIT_$*) -o $(SYNTH_DIR_$*)/area.txt

# MUTANTS
mutants:
	@start=$$(date +%s); status=0; \
	$(PYTHON) dv/mutants/run.py --table $(MUTANTS) --list dv/tests.list \
	  --waivers $(MUTANT_WAIVERS) --equivalent $(MUTANT_PROOFS) --out $(BUILD)/mutants --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) || status=1; \
	echo "mutants took $$(( $$(date +%s) - start )) s"; exit $$status

check-tools:
	@status=0; for tool in $(CI_TOOLS) verilator verilator_coverage slang sby yosys yosys-abc yices-smt2 bitwuzla boolector; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; status=1; }; \
	done; exit $$status

versions:
	@for tool in $(ALL_TOOLS) verilator slang sby yosys; do $$tool --version | head -n 1; done

clean:
	rm -rf $(BUILD)

# FORMAL
# Proofs not yet seen to close within the CI time are held out of make formal
# and run one at a time with make formal-NAME. The known issues say why.
FORMAL_PROOFS = $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_HELD =
FORMAL_JOBS = $(filter-out $(FORMAL_HELD),$(FORMAL_PROOFS))

.PHONY: formal $(FORMAL_PROOFS:%=formal-%)

formal: $(FORMAL_JOBS:%=formal-%)
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no proofs in formal/"; exit 1; }

$(FORMAL_PROOFS:%=formal-%): formal-%:
	sby -f --prefix $(BUILD)/formal/$* formal/$*.sby

# COVERAGE
COVERAGE_MIN ?= 90

.PHONY: coverage coverage-report

# Line and branch figures are the union of the reduced single-lane and
# dual-lane models.
COVERAGE_ALL = $(PYTHON) dv/coverage.py --list dv/tests.list --rtl $(FILELIST_small) $(FILELIST_dual_small) \
  --exclusions dv/coverage_exclusions --min $(COVERAGE_MIN)
COVERAGE_REPORT = $(COVERAGE_ALL) --tier landing --waivers dv/cover_waivers --results $(TEST_RUNS) --out $(BUILD)/coverage
# A waived point that the full tier hits is listed as such in its report.
COVERAGE_FULL_REPORT = $(COVERAGE_ALL) --tier full --waivers dv/cover_waivers --results $(TEST_FULL_RUNS) --out $(BUILD)/coverage-full

# Test failures are reported here by the coverage report, which counts
# passing runs only.
coverage:
	$(RUN_TESTS) || echo "coverage: runs failed, the report below lists them"
	$(COVERAGE_REPORT)

coverage-report:
	$(COVERAGE_REPORT)

# LAYOUT
# The reduced build is some 400,000 cells, far past what the flow takes
# whole, so each unit is laid out on its own at reduced size, from one config
# and SDC. The reset synchronizer (two registers) is not laid out, and the
# destination prefix engine is the source engine with another parameter.
# esn_bvmem is past that size even at reduced size, so one of its two-bank
# strides (esn_bvmem_stride with its default parameters) stands for it, and
# esn_bvmem itself is not laid out. The stride holds the macro reads, the
# row parity and the registered report.
PNR_UNITS ?= esn_intake esn_vmap esn_range esn_scrub esn_resolve esn_action esn_host \
             esn_pfxmgr esn_update esn_pfx esn_bvmem_stride
# PNR_BUILD=dual_small lays out the units of the reduced dual-lane build.
PNR_BUILD ?= small
PNR_FILELIST = $(FILELIST_$(PNR_BUILD))
PNR_DIR = $(abspath $(BUILD)/pnr$(if $(filter small,$(PNR_BUILD)),,-$(PNR_BUILD)))
PNR_CONFIG = $(abspath syn/pnr/config.mk)
PNR_SDC = syn/pnr/esn_acl.sdc
PNR_JOBS ?= 1
PNR_CORES ?= $(JOBS)
PNR_RESULTS = results/asap7/$*/base
PNR_STD_LIBS = $(filter-out %/fakeram%,$(SYNTH_LIBS))
GLS_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GLS_TOP = tb_esn_gls

.PHONY: pnr pnr-gls $(PNR_UNITS:%=pnr-%)

# Every unit is tried, and the table is printed, even where one fails.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(PNR_UNITS:%=pnr-%) pnr-gls || status=1; \
	$(PYTHON) syn/pnr_report.py --flow-reports results/asap7 $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)) \
	  -o $(PNR_DIR)/layout.txt || status=1; \
	exit $$status

PNR_SOURCES = $(PNR_FILELIST) $(FILELIST_full) $(shell grep -v -E '^\s*(//|\#|[-+]|$$)' $(FILELIST_full))

$(PNR_DIR)/%/synth/timing.txt: $(PNR_SOURCES) $(PNR_SDC)
	@mkdir -p $(PNR_DIR)/$*
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_THREADS=$(PNR_CORES) \
	  $(SYNTH) $(PNR_DIR)/$*/synth $* $(PNR_FILELIST) $(PNR_SDC) > $(PNR_DIR)/$*/synth.log 2>&1

# The flow's own makefile runs one step at a time: some of its files are
# written as side effects of other steps, which a parallel make misses.
# The flow takes one script per hook, so the hook before the clock tree is a
# file that sources the reset timing and the tool's own part.
PNR_PRE_CTS = $(abspath syn/pnr/reset_timing.tcl) $(PNR_TOOL_PRE_CTS)

$(PNR_UNITS:%=pnr-%): pnr-%: $(PNR_DIR)/%/synth/timing.txt
	printf 'source %s\n' $(PNR_PRE_CTS) > $(PNR_DIR)/$*/pre_cts.tcl
	cd $(PNR_DIR)/$* && $(MAKE) --no-print-directory -j 1 -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$* WORK_HOME=$(PNR_DIR)/$* \
	  SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/synth/$*.v OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  PRE_CTS_TCL=$(PNR_DIR)/$*/pre_cts.tcl finish > $(PNR_DIR)/$*/flow.log 2>&1
	EQUIV_LIBS="$(PNR_STD_LIBS)" EQUIV_BLACKBOXES="$(MACRO_NAMES)" \
	  $(EQUIV) $(PNR_DIR)/$*/equiv $* $(PNR_FILELIST) $(PNR_DIR)/$*/$(PNR_RESULTS)/6_final.v

# The testbench of the verification plan reads inner signals that a netlist
# does not keep, so the netlist runs its own top-level test.
pnr-gls:
	@mkdir -p $(PNR_DIR)/gls
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  $(SYNTH) $(PNR_DIR)/gls/synth $(TOP) $(FILELIST_small) syn/esn_acl.sdc > $(PNR_DIR)/gls/synth.log 2>&1
	printf '%s\n' +define+ESN_BUILD_SMALL rtl/esn_pkg.sv $(PNR_DIR)/gls/synth/$(TOP).v \
	  -f $(MACRO_LIST) $(GLS_MODELS) syn/gls/$(GLS_TOP).sv > $(PNR_DIR)/gls/gls.f
	$(GLS_SIM) -f $(PNR_DIR)/gls/gls.f --top $(GLS_TOP) > $(PNR_DIR)/gls/sim.log 2>&1 || \
	  { tail -n 20 $(PNR_DIR)/gls/sim.log; exit 1; }
	@grep 'gate-level test passed' $(PNR_DIR)/gls/sim.log
