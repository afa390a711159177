# Leticia-NoC build

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.SUFFIXES:
MAKEFLAGS += --no-builtin-rules --no-print-directory

BUILD := build
# One job per core, and at most one per 4 GiB of memory, because an 8 x 8 or
# buffer-test simulation takes up to 4 GB
JOBS ?= $(shell cores=$$(nproc); slots=$$(awk '/^MemTotal/ {print int($$2 / 4194304)}' /proc/meminfo); \
  jobs=$$(( cores < slots ? cores : slots )); echo $$(( jobs > 0 ? jobs : 1 )))
# Simulator threads per job, so that the jobs together use the cores this run may use
SIM_THREADS ?= $(shell cores=$$(nproc); threads=$$(( cores / $(JOBS) )); echo $$(( threads > 0 ? threads : 1 )))
TEST_TIMEOUT ?= 600
KNOWN_FAILURES := dv/known_failures.txt

# Test registration, one line per test:
# $(call ci_test,NAME,FILE_LIST,TOP,SEEDS,PLUSARGS[,REGRESSION_SEEDS[,RANDOM_INIT[,TIMEOUT]]])
# ci_test runs in CI and in the regression, regression_test in the regression only.
comma := ,
define register_test
$(1) += $(2)
$(2)_FLIST := $(3)
$(2)_TOP := $(4)
$(2)_SEEDS := $(5)
$(2)_PLUSARGS := $(6)
$(2)_REGRESSION_SEEDS := $(7)
$(2)_RANDOM_INIT := $(8)
$(if $(9),$(2)_TIMEOUT := $(9))
endef
ci_test = $(eval $(call register_test,TESTS,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(8)))
regression_test = $(eval $(call register_test,REGRESSION_TESTS,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(8)))

include tools/tools.mk
include rtl/lint/tops.mk
include $(sort $(wildcard dv/*/tests.mk))

# Macros and their simulation models
# Design file lists name no macro model, so that synthesis sees the macro as a cell.
MACRO_MODULES := fakeregfile_64x64
MACRO_MODELS := rtl/macros/fakeregfile_64x64.sv
MACRO_FLIST := rtl/macros/macros_sim.f
CLOCK_GATE_MODULES :=

# Open tools
VERILATOR := verilator
SLANG := slang
VERIBLE_LINT := verible-verilog-lint
PYTHON := python3

# Fail unless a tool is on PATH
# $(1) executable, $(2) role
require = command -v $(1) >/dev/null 2>&1 || { echo "ERROR: $(2) '$(1)' is not on PATH" >&2; exit 1; }

# Fail unless a file exists
# $(1) file, $(2) what it is
require_file = test -f "$(1)" || { echo "ERROR: $(2) '$(1)' is missing" >&2; exit 1; }

.PHONY: help
help:
	@echo "Targets:"
	@echo "  ci                  lint, test, coverage, elab, formal and mutants, as CI runs them"
	@echo "  lint                Verilator -Wall and slang on every lint top"
	@echo "  test [T=name]       every CI test and seed, or one test"
	@echo "  regression          the CI tests, the long runs of REGRESSION_TESTS, the reroute tests in Verilator"
	@echo "                      and the mutant rows kept out of CI"
	@echo "  test-verilator T=   tests built by Verilator, each file list built once"
	@echo "  coverage [T=]       line, branch and cover-point coverage of the smaller unit tests in Verilator"
	@echo "                      (COVERAGE_FULL=1 adds the larger ones and the top level), summary in $(BUILD)/coverage"
	@echo "  elab                synthesis reads each lint top and checks drivers, loops, latches and array reads past the end"
	@echo "  synth [TOP=name]    synthesis at the slow corner, reports in $(BUILD)/synth/<top>"
	@echo "  mutants             mutants of the enabled units against their tests"
	@echo "  mutants-draw N=     add N rows to the mutant table (UNITS= to choose units, MUTANT_SEED= to repeat a draw)"
	@echo "  model               protocol models"
	@echo "  formal              proofs of the slot table, credits, link replay, grants and the crossing FIFO"
	@echo "  formal-full         the longer proofs, which the regression runs"
	@echo "  pnr                 layout of the memory build tile at WC and BC, reports in $(BUILD)/pnr/tile"

# ---------------------------------------------------------------- tests

TEST_DIR := $(BUILD)/test
ALL_TESTS := $(TESTS) $(REGRESSION_TESTS)
SELECTED_TESTS := $(or $(T),$(if $(FULL),$(ALL_TESTS),$(TESTS)))
seeds_of = $(or $(SEED),$(strip $($(1)_SEEDS) $(if $(FULL),$($(1)_REGRESSION_SEEDS))))
timeout_of = $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT))
RUNS := $(foreach test,$(SELECTED_TESTS),$(addprefix $(test).,$(call seeds_of,$(test))))
RUN_TARGETS := $(addprefix run-test/,$(RUNS))

# Check the selection
# $(1) selected tests
define check_tests
for test in $(1); do \
  case " $(ALL_TESTS) " in *" $$test "*) ;; \
    *) echo "ERROR: test '$$test' is not registered in any dv/*/tests.mk" >&2; exit 1 ;; \
  esac; \
done; \
$(foreach test,$(1),test -n "$(call seeds_of,$(test))" || { echo "ERROR: test $(test) has no seeds" >&2; exit 1; };) \
test -n "$(1)" || { echo "ERROR: no tests are registered" >&2; exit 1; }
endef

.PHONY: test $(RUN_TARGETS)
test:
	@$(call check_tests,$(SELECTED_TESTS))
	@$(call require,$(SIM),simulator)
	@mkdir -p $(TEST_DIR)
	@rm -f $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(RUNS)))
	@echo "test: $(words $(RUNS)) runs of $(words $(SELECTED_TESTS)) tests on $(JOBS) jobs"
	@$(MAKE) -j$(JOBS) $(RUN_TARGETS) || true
	@scripts/test_summary.sh $(TEST_DIR) $(KNOWN_FAILURES) $(RUNS)

$(RUN_TARGETS): run-test/%:
	@scripts/run_test.sh $* $($(basename $*)_TOP) $(TEST_DIR)/$*.log $(call timeout_of,$(basename $*)) -- \
	  $(call sim_run,$($(basename $*)_FLIST),$($(basename $*)_TOP),$(patsubst .%,%,$(suffix $*)),$($(basename $*)_PLUSARGS),$($(basename $*)_RANDOM_INIT))

# Compile one test without running it
.PHONY: test-build list-tests
test-build:
	@test -n "$(T)" || { echo "ERROR: test-build needs T=<test>" >&2; exit 1; }
	@$(call check_tests,$(T))
	@$(call require,$(SIM),simulator)
	@$(call require_file,$($(T)_FLIST),file list of $(T))
	@echo "test-build: $(T)"
	@$(call sim_build,$($(T)_FLIST),$($(T)_TOP))

list-tests:
	@echo $(TESTS)

# Run the full regression: the CI tests and the long runs kept out of CI,
# the reroute tests built by Verilator, the mutant rows kept out of CI and the
# longer proofs
# The summaries are added up. A step that ends without a summary, such as
# a Verilator build that fails, counts every one of its runs as failed.
REGRESSION_VERILATOR_TESTS := top_reroute_at top_reroute_after top_reroute_before
REGRESSION_DIR := $(BUILD)/regression
MUTANT_REGRESSION_ROWS := $(shell grep -v '^\#' dv/mutants/regression_rows.txt 2>/dev/null)
full_runs = $(foreach test,$(1),$(addprefix $(test).,$(or $(SEED),$(strip $($(test)_SEEDS) $($(test)_REGRESSION_SEEDS)))))

.PHONY: regression
regression:
	@mkdir -p $(REGRESSION_DIR)
	@$(MAKE) test FULL=1 2>&1 | tee $(REGRESSION_DIR)/test.log || true
	@$(MAKE) test-verilator FULL=1 T="$(REGRESSION_VERILATOR_TESTS)" 2>&1 | tee $(REGRESSION_DIR)/verilator.log || true
	@$(MAKE) mutants MUTANT_SET=regression MUTANT_REFERENCE=$(abspath $(TEST_DIR)) 2>&1 \
	  | tee $(REGRESSION_DIR)/mutants.log || true
	@$(MAKE) formal-full 2>&1 | tee $(REGRESSION_DIR)/formal.log || true
	@passed=0; failed=0; \
	for step in test:$(words $(call full_runs,$(ALL_TESTS))) \
	  verilator:$(words $(call full_runs,$(REGRESSION_VERILATOR_TESTS))) \
	  mutants:$(if $(MUTANT_REGRESSION_ROWS),$(words $(MUTANT_REGRESSION_ROWS)),1) \
	  formal:$(words $(FORMAL_FULL_PROOFS)); do \
	  name=$${step%%:*}; runs=$${step#*:}; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(REGRESSION_DIR)/$$name.log | tail -n 1 || true); \
	  if [ -z "$$line" ]; then \
	    echo "regression: $$name ended without a summary, so its $$runs runs count as failed"; \
	    line="0 passed, $$runs failed"; \
	  fi; \
	  set -- $$line; \
	  echo "regression $$name: $$line"; \
	  passed=$$((passed + $$1)); \
	  failed=$$((failed + $$3)); \
	done; \
	echo "---- regression summary"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Build and run tests in Verilator
# A testbench top that names modules in VERILATOR_HIER_<top> is built with
# them as hierarchical blocks, so every instance shares one compiled model.
# Tests of one file list share one build; COVERAGE=1 builds with line, branch
# and cover-point coverage into a separate model.
VERILATOR_DIR := $(BUILD)/verilator
VERILATOR_FLAGS ?=
VERILATOR_JOBS ?= $(shell echo $$(( $(JOBS) < 3 ? $(JOBS) : 3 )))

# Blocks of the memory and stream builds
# A block needs plain ports, and the tiles have them, so every tile instance
# shares one compiled model.
VERILATOR_HIER_tb_top ?= lnc_tile_axi
VERILATOR_HIER_tb_top_axis ?= lnc_tile_axis
VERILATOR_TESTS = $(T)
VERILATOR_RUNS = $(foreach test,$(VERILATOR_TESTS),$(addprefix $(test).,$(call seeds_of,$(test))))
verilator_model = $(VERILATOR_DIR)/model/$(basename $(notdir $($(1)_FLIST)))$(if $(strip $($(1)_RANDOM_INIT)),_unique)$(if $(COVERAGE),_coverage)
verilator_options = $(if $(strip $($(1)_RANDOM_INIT)),--x-assign unique --x-initial unique) \
  $(if $(COVERAGE),--coverage-line --coverage-user) $(VERILATOR_FLAGS) $($(1)_VERILATOR_FLAGS)

# Build the model of one test unless this call has built it
# $(1) test
define verilator_build
case " $$built " in *" $(call verilator_model,$(1)) "*) ;; *) \
  $(PYTHON) scripts/verilator_build.py --flist $($(1)_FLIST) --top $($(1)_TOP) \
    --out $(call verilator_model,$(1)) --jobs $(VERILATOR_JOBS) --verilator $(VERILATOR) \
    $(addprefix --hier ,$(VERILATOR_HIER_$($(1)_TOP))) -- $(strip $(call verilator_options,$(1))); \
  built="$$built $(call verilator_model,$(1))" ;; esac;
endef

# Run every seed of one test, with its coverage in its own file
# The model's output is line-buffered, because a run stopped at its time-out
# would otherwise lose every progress line still in the buffer.
# $(1) test
define verilator_run
$(foreach seed,$(call seeds_of,$(1)),scripts/run_test.sh $(1).$(seed) $($(1)_TOP) $(VERILATOR_DIR)/$(1).$(seed).log \
  $(call timeout_of,$(1)) -- stdbuf -oL $(call verilator_model,$(1))/obj/sim +verilator+seed+$(seed) \
  $(if $(strip $($(1)_RANDOM_INIT)),+verilator+rand+reset+2) \
  $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE_DIR)/data/$(1).$(seed).dat) $($(1)_PLUSARGS) || true;)
endef

.PHONY: test-verilator
test-verilator:
	@test -n "$(VERILATOR_TESTS)" || { echo "ERROR: test-verilator needs T=<test>" >&2; exit 1; }
	@$(call check_tests,$(VERILATOR_TESTS))
	@$(call require,$(VERILATOR),Verilator)
	@$(call require,$(PYTHON),Python)
	@$(call require,stdbuf,stdbuf)
	@$(foreach test,$(VERILATOR_TESTS),$(call require_file,$($(test)_FLIST),file list of $(test));)
	@mkdir -p $(VERILATOR_DIR) $(if $(COVERAGE),$(COVERAGE_DIR)/data)
	@rm -f $(addprefix $(VERILATOR_DIR)/,$(addsuffix .result,$(VERILATOR_RUNS)))
	@built=""; $(foreach test,$(VERILATOR_TESTS),$(call verilator_build,$(test)))
	@$(foreach test,$(VERILATOR_TESTS),$(call verilator_run,$(test)))
	@scripts/test_summary.sh $(VERILATOR_DIR) $(KNOWN_FAILURES) $(VERILATOR_RUNS)

# Coverage of the smaller unit testbenches, or of T=
# Every CI test of the listed file lists runs on its CI seeds, and each model is
# built by one job, the larger ones first. COVERAGE_FULL=1 adds the AXI NI, the
# router, the probe unit, the allocator and both top-level builds, whose models
# take too long to build for CI. The summary and the annotated sources go to
# $(COVERAGE_DIR).
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_CI_LISTS := dv/bist/tb_lnc_bist.f dv/ibuf/tb_lnc_ibuf.f dv/fmgr/tb_lnc_fmgr.f dv/link/tb_lnc_link.f \
  dv/regs/tb_lnc_regs.f dv/regs/tb_lnc_regs_stream.f dv/common/tb_lnc_secded.f dv/common/tb_lnc_crc16.f \
  dv/common/tb_lnc_cdc_fifo.f dv/common/tb_lnc_arb.f dv/common/tb_lnc_ram_1r1w.f
COVERAGE_FULL_LISTS := dv/top/tb_top_2x2.f dv/top_axis/tb_top_axis.f dv/router/tb_lnc_router_circuit.f \
  dv/ni/tb_lnc_axi_ni.f dv/alloc/tb_lnc_alloc.f dv/probe/tb_lnc_probe.f
COVERAGE_FULL ?=
COVERAGE_LISTS ?= $(if $(COVERAGE_FULL),$(COVERAGE_FULL_LISTS)) $(COVERAGE_CI_LISTS)
COVERAGE_TESTS ?= $(strip $(foreach list,$(COVERAGE_LISTS),$(foreach test,$(TESTS),$(if $(filter $(list),$($(test)_FLIST)),$(test)))))
COVERAGE_SELECTED = $(or $(T),$(COVERAGE_TESTS))
COVERAGE_RUNS = $(foreach test,$(COVERAGE_SELECTED),$(addprefix $(test).,$(call seeds_of,$(test))))
COVERAGE_DESIGN := rtl/lnc_mesh_axi.f rtl/lnc_mesh_axis.f
COVERAGE_WAIVERS := dv/coverage_waivers.txt
COVERAGE_SHORTFALLS := dv/coverage_shortfalls.txt
COVERAGE_POINTS := dv/coverage_points.txt
VERILATOR_COVERAGE := verilator_coverage

# Models in order of first use, each with its tests
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
coverage_model = $(basename $(notdir $($(1)_FLIST)))$(if $(strip $($(1)_RANDOM_INIT)),_unique)
COVERAGE_MODELS = $(strip $(call unique,$(foreach test,$(COVERAGE_SELECTED),$(call coverage_model,$(test)))))
coverage_tests_of = $(strip $(foreach test,$(COVERAGE_SELECTED),$(if $(filter $(1),$(call coverage_model,$(test))),$(test))))
COVERAGE_TARGETS = $(addprefix coverage-model/,$(COVERAGE_MODELS))

.PHONY: coverage $(COVERAGE_TARGETS)
coverage:
	@$(call require,$(VERILATOR_COVERAGE),verilator_coverage)
	@$(call require,$(PYTHON),Python)
	@$(call check_tests,$(COVERAGE_SELECTED))
	@$(foreach file,$(COVERAGE_WAIVERS) $(COVERAGE_SHORTFALLS) $(COVERAGE_POINTS),$(call require_file,$(file),coverage list);)
	@rm -rf $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)/data
	@echo "coverage: $(words $(COVERAGE_RUNS)) runs of $(words $(COVERAGE_SELECTED)) tests in $(words $(COVERAGE_MODELS)) models on $(JOBS) jobs"
	@$(MAKE) -j$(JOBS) COVERAGE=1 $(COVERAGE_TARGETS) || true
	@status=0; scripts/test_summary.sh $(VERILATOR_DIR) $(KNOWN_FAILURES) $(COVERAGE_RUNS) || status=$$?; \
	files=$$(ls $(COVERAGE_DIR)/data/*.dat 2>/dev/null || true); \
	test -n "$$files" || { echo "ERROR: no run wrote coverage data" >&2; exit 1; }; \
	$(PYTHON) scripts/verilator_coverage.py --tool $(VERILATOR_COVERAGE) --out $(COVERAGE_DIR) \
	  $(addprefix --design ,$(COVERAGE_DESIGN)) --waivers $(COVERAGE_WAIVERS) --shortfalls $(COVERAGE_SHORTFALLS) \
	  --cover-points $(COVERAGE_POINTS) $$files || status=$$?; \
	exit $$status

# Build one model and run its tests, with the output kept until the model is done
$(COVERAGE_TARGETS): coverage-model/%:
	@start=$$SECONDS; status=0; \
	$(MAKE) test-verilator COVERAGE=1 VERILATOR_JOBS=1 VERILATOR_TESTS="$(call coverage_tests_of,$*)" \
	  >$(COVERAGE_DIR)/$*.log 2>&1 || status=$$?; \
	grep -E '^(verilator-build: built|PASS|FAIL|TIMEOUT|ERROR)' $(COVERAGE_DIR)/$*.log || true; \
	echo "coverage: $* done in $$((SECONDS - start)) s$$([ $$status -eq 0 ] || echo ", with failures, log $(COVERAGE_DIR)/$*.log")"

# ---------------------------------------------------------------- lint and elab

ELAB_DIR := $(BUILD)/elab
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_OPTIONS := rtl/lint/slang.f
LINT_TARGETS := $(addprefix lint-top/,$(LINT_TOPS))
ELAB_TARGETS := $(addprefix elab-top/,$(LINT_TOPS))
module_of = $(or $($(1)_TOP),$(1))

.PHONY: lint $(LINT_TARGETS)
lint: $(LINT_TARGETS)
	@test -n "$(LINT_TOPS)" || { echo "ERROR: rtl/lint/tops.mk lists no lint tops" >&2; exit 1; }
	@echo "lint: $(words $(LINT_TOPS)) tops clean"

$(LINT_TARGETS): lint-top/%:
	@$(call require,$(VERILATOR),Verilator)
	@$(call require,$(SLANG),slang)
	@$(call require_file,$($*_FLIST),file list of lint top $*)
	@echo "lint $*: Verilator -Wall"
	@$(VERILATOR) --lint-only --quiet -Wall $(VERILATOR_WAIVERS) -f $($*_FLIST) -f $(MACRO_FLIST) \
	  --top-module $(call module_of,$*) $(addprefix -G,$($*_PARAMS))
	@echo "lint $*: slang"
	@$(SLANG) -q -f $(SLANG_OPTIONS) -f $($*_FLIST) -f $(MACRO_FLIST) \
	  --top $(call module_of,$*) $(addprefix -G ,$($*_PARAMS))

.PHONY: elab $(ELAB_TARGETS)
elab: $(ELAB_TARGETS)
	@test -n "$(LINT_TOPS)" || { echo "ERROR: rtl/lint/tops.mk lists no lint tops" >&2; exit 1; }
	@echo "elab: $(words $(LINT_TOPS)) tops clean"

$(ELAB_TARGETS): elab-top/%:
	@$(call require,$(SYNTH),synthesis)
	@$(call require_file,$($*_FLIST),file list of lint top $*)
	@mkdir -p $(ELAB_DIR)
	@test -n '$(ELAB_INDEX_PATTERN)' || { echo "ERROR: tools/tools.mk sets no ELAB_INDEX_PATTERN" >&2; exit 1; }
	@echo "elab $*: latches, loops, undriven and multiply driven nets, array reads past the end"
	@$(call elab_check,$(call module_of,$*),$($*_FLIST),$($*_PARAMS),$(MACRO_MODELS),$(MACRO_MODULES) $(CLOCK_GATE_MODULES)) \
	  >$(ELAB_DIR)/$*.log 2>&1 || { cat $(ELAB_DIR)/$*.log; echo "ERROR: elab of $* failed, log $(ELAB_DIR)/$*.log" >&2; exit 1; }
	@grep -i '^warning' $(ELAB_DIR)/$*.log || true
	@status=0; grep -E '$(ELAB_INDEX_PATTERN)' $(ELAB_DIR)/$*.log >/dev/null || status=$$?; \
	case $$status in \
	  0) grep -E '$(ELAB_INDEX_PATTERN)' $(ELAB_DIR)/$*.log | grep -iv '^warning' || true; \
	     echo "ERROR: elab of $* found array reads that can pass the end, log $(ELAB_DIR)/$*.log" >&2; exit 1 ;; \
	  1) ;; \
	  *) echo "ERROR: elab of $* could not search its log $(ELAB_DIR)/$*.log" >&2; exit 1 ;; \
	esac

# ---------------------------------------------------------------- synthesis

SYNTH_DIR := $(BUILD)/synth
lnc_axi_ni_syn_FLIST := syn/lnc_axi_ni_syn.f
lnc_axi_ni_syn_SDC := syn/lnc_ni.sdc
lnc_tile_axi_syn_FLIST := syn/lnc_tile_axi_syn.f
lnc_tile_axi_syn_SDC := syn/lnc_tile_axi.sdc
lnc_tile_axis_syn_FLIST := syn/lnc_tile_axis_syn.f
lnc_tile_axis_syn_SDC := syn/lnc_tile_axis.sdc
TOP ?= lnc_router
SYNTH_FLIST := $(or $(FLIST),$($(TOP)_FLIST),rtl/$(TOP).f)
SYNTH_SDC ?= $(or $($(TOP)_SDC),syn/lnc.sdc)
lnc_router_syn_FLIST := syn/lnc_router_syn.f
lnc_router_syn_SDC := syn/lnc_router.sdc
SYNTH_STAGES ?= syn/$(TOP).stages
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SLOW_LIBS ?= $(addprefix $(PLATFORM_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
TECH_LEF ?= $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
CELL_LEF ?= $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
MACRO_LIBS ?= $(foreach macro,$(MACRO_MODULES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
MACRO_LEFS ?= $(foreach macro,$(MACRO_MODULES),$(PLATFORM_DIR)/lef/$(macro).lef)
DONT_USE_CELLS ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set, so the ASAP7 platform cannot be found" >&2; exit 1; }
	@$(call require,$(SYNTH),synthesis)
	@$(call require_file,$(SYNTH_FLIST),file list of $(TOP))
	@$(call require_file,$(SYNTH_SDC),constraints)
	@$(foreach file,$(SLOW_LIBS) $(TECH_LEF) $(CELL_LEF) $(MACRO_LIBS) $(MACRO_LEFS),$(call require_file,$(file),ASAP7 file);)
	@mkdir -p $(SYNTH_DIR)/$(TOP)
	@echo "synth: $(TOP) at the slow corner into $(SYNTH_DIR)/$(TOP)"
	@SYNTH_TOP=$(TOP) SYNTH_FLIST=$(SYNTH_FLIST) SYNTH_PARAMS="$(or $(PARAMS),$($(TOP)_PARAMS))" SYNTH_SDC=$(SYNTH_SDC) \
	  SYNTH_OUT=$(SYNTH_DIR)/$(TOP) SYNTH_LIBS="$(SLOW_LIBS)" SYNTH_MACRO_LIBS="$(MACRO_LIBS)" \
	  SYNTH_TECH_LEF=$(TECH_LEF) SYNTH_CELL_LEF=$(CELL_LEF) SYNTH_MACRO_LEFS="$(MACRO_LEFS)" \
	  SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	  SYNTH_STAGES=$(wildcard $(SYNTH_STAGES)) SYNTH_THREADS=$(JOBS) \
	  $(call synth_run,$(SYNTH_DIR)/$(TOP))

# ---------------------------------------------------------------- mutants

# Draw N rows from UNITS (every unit when empty) with MUTANT_SEED (random when empty)
# MUTANT_SPREAD=1 gives each of UNITS an equal share, half of it control lines.
N ?= 30
UNITS ?=
MUTANT_SEED ?=
MUTANT_SPREAD ?=
MUTANT_TIMEOUT ?=
# Rows of CI (ci), of the regression only (regression) or both (all), and row
# ids to run instead of the whole set
MUTANT_SET ?= ci
MUTANT_ROWS ?=
# A result folder of a test step on this same tree, so the mutant step need not
# run its tests again without a mutant (CI passes its own test step's folder)
MUTANT_REFERENCE ?=
MUTANT_DIR := $(BUILD)/mutants
MUTANT_SCRIPT := $(PYTHON) scripts/mutants.py --work $(MUTANT_DIR)

.PHONY: mutants mutants-draw mutants-prune
mutants:
	@$(call require,$(PYTHON),Python)
	@start=$$SECONDS; status=0; \
	$(MUTANT_SCRIPT) run --jobs $(JOBS) --set $(MUTANT_SET) $(if $(MUTANT_TIMEOUT),--timeout $(MUTANT_TIMEOUT)) \
	  $(if $(strip $(MUTANT_ROWS)),--rows "$(strip $(MUTANT_ROWS))") \
	  $(if $(MUTANT_REFERENCE),--reference $(MUTANT_REFERENCE)) || status=$$?; \
	echo "mutants: $$((SECONDS - start)) s on $(JOBS) jobs"; \
	exit $$status

mutants-draw:
	@$(call require,$(PYTHON),Python)
	@$(call require,shuf,shuf)
	@$(MUTANT_SCRIPT) draw $(N) $(if $(strip $(UNITS)),--units "$(strip $(UNITS))") $(if $(MUTANT_SEED),--seed $(MUTANT_SEED)) \
	  $(if $(MUTANT_SPREAD),--spread)

mutants-prune:
	@$(call require,$(PYTHON),Python)
	@$(MUTANT_SCRIPT) prune

# ---------------------------------------------------------------- models and later checks

.PHONY: model pnr formal formal-full
model:
	@$(call require_file,model/run.sh,model runner)
	@bash model/run.sh

# Layout in the OpenROAD flow
include tools/pnr.mk
PNR_DIR := $(BUILD)/pnr
PNR_BLOCK ?= tile
PNR_CORES ?= 4
PNR_TARGET ?= finish
pnr_tile_TOP := lnc_tile_axi_syn
pnr_tile_SDC := pnr/lnc_tile_axi.sdc
pnr_tile_PARAMS ?= FLIT_W=64
PNR_TOP = $(pnr_$(PNR_BLOCK)_TOP)
PNR_WORK = $(PNR_DIR)/$(PNR_BLOCK)
PNR_NETLIST = $(PNR_WORK)/synth/$(PNR_TOP)/$(PNR_TOP).v

pnr:
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set, so the OpenROAD flow cannot be found" >&2; exit 1; }
	@test -n "$(PNR_TOP)" || { echo "ERROR: layout block '$(PNR_BLOCK)' is not defined" >&2; exit 1; }
	@$(call require,$(PNR),router)
	@$(call require_file,$(pnr_$(PNR_BLOCK)_SDC),layout constraints)
	@mkdir -p $(PNR_WORK)
	@echo "pnr $(PNR_BLOCK): synthesis of $(PNR_TOP) with $(or $(pnr_$(PNR_BLOCK)_PARAMS),default parameters)"
	@$(MAKE) synth TOP=$(PNR_TOP) PARAMS="$(pnr_$(PNR_BLOCK)_PARAMS)" BUILD=$(PNR_WORK) JOBS=$(PNR_CORES) \
	  >$(PNR_WORK)/synth.log 2>&1 || { tail -20 $(PNR_WORK)/synth.log; echo "ERROR: synthesis of $(PNR_TOP) failed" >&2; exit 1; }
	@echo "pnr $(PNR_BLOCK): flow on $(PNR_CORES) cores into $(PNR_WORK), log $(PNR_WORK)/flow.log"
	@start=$$SECONDS; \
	($(call pnr_run,pnr/config.mk,$(PNR_WORK),$(PNR_TOP),$(PNR_NETLIST),$(pnr_$(PNR_BLOCK)_SDC),$(PNR_CORES),$(PNR_TARGET))) \
	  >$(PNR_WORK)/flow.log 2>&1 || { tail -30 $(PNR_WORK)/flow.log; echo "ERROR: the flow stopped, log $(PNR_WORK)/flow.log" >&2; exit 1; }; \
	echo "pnr $(PNR_BLOCK): flow took $$((SECONDS - start)) s"
	@$(PYTHON) pnr/check_reports.py $(PNR_WORK) $(PNR_TOP)

# Formal proofs at small sizes
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS ?= arb alloc_out alloc pool pool_local pool_cover credit credit_cover link_replay \
  link_replay_cover cdc_fifo

# Proofs too long for CI, run by the regression
FORMAL_FULL_PROOFS ?= cdc_fifo_cover link_progress
FORMAL_FULL_TIME_LIMIT ?= 3600

formal:
	@$(call require_file,formal/run.sh,formal runner)
	@start=$$SECONDS; status=0; \
	bash formal/run.sh $(abspath $(FORMAL_DIR)) $(FORMAL_PROOFS) || status=$$?; \
	echo "formal: $$((SECONDS - start)) s"; \
	exit $$status

formal-full:
	@$(call require_file,formal/run.sh,formal runner)
	@start=$$SECONDS; status=0; \
	FORMAL_TIME_LIMIT=$(FORMAL_FULL_TIME_LIMIT) bash formal/run.sh $(abspath $(FORMAL_DIR)) \
	  $(FORMAL_FULL_PROOFS) || status=$$?; \
	echo "formal-full: $$((SECONDS - start)) s"; \
	exit $$status

# ---------------------------------------------------------------- CI

CI_STEPS := lint test coverage elab formal mutants
CI_DIR := $(BUILD)/ci

# Check every tool that CI needs
.PHONY: tools-check
tools-check:
	@$(call require,$(SIM),simulator)
	@$(call require,$(SYNTH),synthesis)
	@$(call require,$(VERILATOR),Verilator)
	@$(call require,$(VERILATOR_COVERAGE),verilator_coverage)
	@$(call require,$(SLANG),slang)
	@$(call require,$(VERIBLE_LINT),Verible)
	@$(call require,$(PYTHON),Python)
	@$(call require,shuf,shuf)
	@$(call require,timeout,timeout)
	@$(call require,sby,formal proof runner)
	@$(call require,yosys,formal front end)
	@echo "tools-check: all tools found"

# Run every step, then repeat the test count as the last line
.PHONY: ci
ci: tools-check
	@mkdir -p $(CI_DIR)
	@echo "ci: $(JOBS) jobs of $(SIM_THREADS) simulator threads on $$(nproc) cores"
	@failed=""; times=""; \
	for step in $(CI_STEPS); do \
	  echo "==== ci: $$step"; \
	  start=$$SECONDS; \
	  $(MAKE) -j$(JOBS) $$step MUTANT_REFERENCE=$(abspath $(TEST_DIR)) 2>&1 | tee $(CI_DIR)/$$step.log || failed="$$failed $$step"; \
	  times="$$times$$(printf '%-8s %5d s' $$step $$((SECONDS - start)))\n"; \
	done; \
	echo "==== ci: step times"; \
	printf "$$times"; \
	printf '%-8s %5d s\n' total $$SECONDS; \
	if [ -n "$$failed" ]; then echo "ci: failed steps:$$failed"; else echo "ci: all steps passed"; fi; \
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CI_DIR)/test.log | tail -n 1 || echo "0 passed, 1 failed"; \
	test -z "$$failed"

.PHONY: clean
clean:
	rm -rf $(BUILD)
