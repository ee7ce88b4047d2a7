# Teesdale-MIMO build

include tools/tools.mk

UNITS := ctl ingest qr lll state_buf search llr out
UNIT_TOPS := $(addprefix tdm_,$(UNITS)) tdm_top
PRIMITIVE_TOPS := tdm_fifo tdm_elastic tdm_ram_sp

# Set to 1 once every unit exists, so that a missing unit fails lint and elab
REQUIRE_ALL ?= 1

JOBS ?= $(shell nproc)
TESTS ?= *
BUILD := build

# File lists
BASE_FILES := $(shell grep -E '^rtl/(pkg|if)/' rtl/tdm_top.f)
COMMON_FILES := -f rtl/common/common.f
COMMON_CHECKERS := -f rtl/checkers/tdm_common_checkers.f
MACRO_MODELS := rtl/common/tdm_fakeram_models.sv
MACRO_DEFINE := TDM_RAM_MACROS
VERILATOR_WAIVERS := rtl/lint/tdm_waivers.vlt
VERILATOR_UNIT_WAIVERS := rtl/lint/tdm_unit_waivers.vlt
SLANG_WAIVERS := -f rtl/lint/tdm_slang.f

# A unit is present once its file list names a source
unit_present = $(if $(shell grep -lvE '^\s*(//.*)?$$' rtl/$(1)/tdm_$(1).f 2>/dev/null),1)
PRESENT_UNITS := $(foreach unit,$(UNITS),$(if $(call unit_present,$(unit)),$(unit)))
MISSING_UNITS := $(filter-out $(PRESENT_UNITS),$(UNITS))
TOP_PRESENT := $(if $(MISSING_UNITS),,$(wildcard rtl/top/tdm_top.sv))

LINT_TOPS := $(PRIMITIVE_TOPS) $(addprefix tdm_,$(PRESENT_UNITS)) $(if $(TOP_PRESENT),tdm_top)
SKIPPED_TOPS := $(filter-out $(LINT_TOPS),$(UNIT_TOPS))

# A unit is checked through its testbench top, which gives its interface ports their types. A unit top
# alone would get interfaces with default parameters.
unit_name = $(1:tdm_%=%)
is_unit = $(filter $(addprefix tdm_,$(UNITS)),$(1))
unit_wrapper = $(wildcard dv/unit/$(call unit_name,$(1))/$(1)_tb_top.sv)
check_top = $(if $(call is_unit,$(1)),$(if $(call unit_wrapper,$(1)),$(1)_tb_top,$(1)),$(1))

# Shipped, checker and macro-mapped builds of every top
shipped_files = $(if $(filter tdm_top,$(1)),-f rtl/tdm_top.f,$(if $(filter $(PRIMITIVE_TOPS),$(1)),$(COMMON_FILES),$(BASE_FILES) $(COMMON_FILES) -f rtl/$(call unit_name,$(1))/$(1).f $(call unit_wrapper,$(1))))
sim_files = $(if $(filter tdm_top,$(1)),-f rtl/tdm_sim.f,$(call shipped_files,$(1)) $(COMMON_CHECKERS) $(if $(filter $(PRIMITIVE_TOPS),$(1)),,-f rtl/checkers/$(1)_checkers.f))

# The RAM wrapper is also checked at a size that tiles macros in both directions
LINT_PARAMS_tdm_ram_sp_macros := -GDEPTH=600 -GWIDTH=70 -GMACRO_DEPTH=256 -GMACRO_WIDTH=64
ELAB_PARAMS_tdm_ram_sp_macros := $(patsubst -G%,--param %,$(LINT_PARAMS_tdm_ram_sp_macros))

.PHONY: all ci lint lint-run test test-list elab elab-run tools clean check-units

all: ci

# Units whose share of the mutant table runs in CI
MUTANT_UNITS ?= ctl ingest qr lll state_buf search search_pipe llr out

# Every unit runs at the top level, so CI runs all six checks, each even when another fails
ci:
	@status=0; \
	for check in lint elab test mutants formal coverage; do \
	  echo "ci: make $$check"; \
	  $(MAKE) --no-print-directory $$check || { echo "ci: make $$check failed"; status=1; }; \
	done; \
	exit $$status

check-units:
ifneq ($(SKIPPED_TOPS),)
ifeq ($(REQUIRE_ALL),1)
	@echo "missing: $(SKIPPED_TOPS)"; exit 1
else
	@echo "not built yet, skipped: $(SKIPPED_TOPS)"
endif
endif

tools:
	@$(TOOL_VERSIONS)

# Lint
LINT_JOBS := $(foreach top,$(LINT_TOPS),$(foreach build,shipped sim macros,lint-$(top)-$(build)))

lint: check-units
	@echo "lint: $(LINT_TOPS)"
	@$(MAKE) --no-print-directory -k -j$(JOBS) -O lint-run
	@echo "lint: clean"

lint-run: $(LINT_JOBS)

define lint_rule
lint-$(1)-$(2):
	@mkdir -p $(BUILD)/lint
	@echo "lint: $(1) $(2) build"
	@$$(VERILATOR_LINT) $(VERILATOR_WAIVERS) $(if $(call is_unit,$(1)),$(VERILATOR_UNIT_WAIVERS)) $(3) --top-module $(call check_top,$(1)) $(4) > $(BUILD)/lint/$(1)-$(2).verilator.log 2>&1 \
	  || { cat $(BUILD)/lint/$(1)-$(2).verilator.log; echo "lint: Verilator refused $(1) $(2) build"; exit 1; }
	@$$(SLANG_LINT) $(SLANG_WAIVERS) $(3) --top $(call check_top,$(1)) $(4) > $(BUILD)/lint/$(1)-$(2).slang.log 2>&1 \
	  || { cat $(BUILD)/lint/$(1)-$(2).slang.log; echo "lint: slang refused $(1) $(2) build"; exit 1; }
endef
$(foreach top,$(LINT_TOPS),$(eval $(call lint_rule,$(top),shipped,$(call shipped_files,$(top)),)))
$(foreach top,$(LINT_TOPS),$(eval $(call lint_rule,$(top),sim,$(call sim_files,$(top)),)))
$(foreach top,$(LINT_TOPS),$(eval $(call lint_rule,$(top),macros,-D$(MACRO_DEFINE) $(MACRO_MODELS) $(call shipped_files,$(top)),$(LINT_PARAMS_$(top)_macros))))

# Synthesis lint of the shipped and the macro-mapped build
ELAB_TOPS := $(LINT_TOPS)
ELAB_JOBS := $(foreach top,$(ELAB_TOPS),elab-$(top)-shipped elab-$(top)-macros)

elab: check-units
	@echo "elab: $(or $(ELAB_TOPS),nothing to check)"
	@$(MAKE) --no-print-directory -k -j$(JOBS) -O elab-run

elab-run: $(ELAB_JOBS)

define elab_rule
elab-$(1)-$(2):
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(1) $(2) build"
	@$$(ELAB) --top $(call check_top,$(1)) $(3) $$(ELAB_PARAMS_$(1)_$(2)) -- $(4) > $(BUILD)/elab/$(1)-$(2).log 2>&1 \
	  && tail -n 1 $(BUILD)/elab/$(1)-$(2).log \
	  || { cat $(BUILD)/elab/$(1)-$(2).log; exit 1; }
endef
$(foreach top,$(ELAB_TOPS),$(eval $(call elab_rule,$(top),shipped,,$(call shipped_files,$(top)))))
$(foreach top,$(ELAB_TOPS),$(eval $(call elab_rule,$(top),macros,--define $(MACRO_DEFINE) --models $(MACRO_MODELS),$(call shipped_files,$(top)))))

# Tests from every dv/**/tests.toml
test:
	@python3 dv/run_tests.py --sim "$(SIM)" --jobs $(JOBS) --build $(BUILD)/test --tests "$(TESTS)"

test-list:
	@python3 dv/run_tests.py --sim "$(SIM)" --list --tests "$(TESTS)"

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test

# ------------------------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------------------------

SYNTH := tools/synth.sh
SYNTH_REPORT := syn/report.py
SYNTH_SDC := syn/tdm_top.sdc
SYNTH_BUILD := $(BUILD)/syn
SYNTH_THREADS ?= $(if $(TOP_PRESENT),$(JOBS),2)

# The whole top once every unit exists, else every unit on its own. The search stages stand in for
# the search unit until it exists.
SYNTH_STAGES := $(if $(filter search,$(MISSING_UNITS)),$(if $(wildcard rtl/search/tdm_search_pipe.f),search_pipe))
SYNTH_RUNS := $(if $(TOP_PRESENT),tdm_top,$(PRESENT_UNITS) $(SYNTH_STAGES))

synth_top = $(if $(filter tdm_top,$(1)),tdm_top,$(if $(filter search_pipe,$(1)),tdm_search_pipe_tb_top,$(call check_top,tdm_$(1))))
synth_files = $(if $(filter tdm_top,$(1)),-f rtl/tdm_top.f,$(if $(filter search_pipe,$(1)),$(BASE_FILES) $(COMMON_FILES) -f rtl/search/tdm_search_pipe.f dv/unit/stages/tdm_search_pipe_tb_top.sv,$(call shipped_files,tdm_$(1))))
synth_groups = $(if $(filter tdm_top,$(1)),$(foreach unit,$(UNITS),--group '$(unit):tdm_$(unit):u_$(unit)/*'),--group '$(1):tdm_$(1):')

.PHONY: synth synth-run $(addprefix synth-,$(SYNTH_RUNS))

synth:
	@echo "synthesis: $(SYNTH_RUNS)"
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) synth-run || status=1; \
	mkdir -p $(SYNTH_BUILD); \
	python3 $(SYNTH_REPORT) $(addprefix $(SYNTH_BUILD)/,$(SYNTH_RUNS)) > $(SYNTH_BUILD)/summary.txt || status=1; \
	cat $(SYNTH_BUILD)/summary.txt; \
	exit $$status

synth-run: $(addprefix synth-,$(SYNTH_RUNS))

define synth_rule
synth-$(1):
	@$(SYNTH) --top $(call synth_top,$(1)) --out $(SYNTH_BUILD)/$(1) --sdc $(SYNTH_SDC) --define $(MACRO_DEFINE) \
	  --models $(MACRO_MODELS) --threads $(SYNTH_THREADS) $(call synth_groups,$(1)) -- $(call synth_files,$(1))
endef
$(foreach run,$(SYNTH_RUNS),$(eval $(call synth_rule,$(run))))

# Search unit alone with every part kept as a module of its own, for its size by part. Not part of
# make ci.
SEARCH_PARTS := fe fe_bank rotate loader backlog y0_fifo pipe stage ctx expand centre count select sort8 \
  merge gather
SEARCH_PARTS_BUILD := $(SYNTH_BUILD)/search_parts
SEARCH_PARTS_THREADS ?= 3

.PHONY: synth-search-parts

synth-search-parts:
	@$(SYNTH) --top $(call synth_top,search) --out $(SEARCH_PARTS_BUILD) --sdc $(SYNTH_SDC) --define $(MACRO_DEFINE) \
	  --models $(MACRO_MODELS) --threads $(SEARCH_PARTS_THREADS) --group 'search:tdm_search:' \
	  $(foreach part,$(SEARCH_PARTS),--group '$(part):tdm_search_$(part):') -- $(call synth_files,search)
	@python3 syn/search_parts.py $(SEARCH_PARTS_BUILD) $(SEARCH_PARTS)

# Layout of units, outside CI
include syn/pnr.mk

# ----------------------------------------------------------------------------------------------------------
# Coverage

COVERAGE_BUILD := $(BUILD)/coverage

.PHONY: coverage

# Line, branch and cover point coverage of every registered simulator test under Verilator
coverage:
	@python3 dv/coverage.py --jobs $(JOBS) --build $(COVERAGE_BUILD) --tests "$(TESTS)"

# Formal proofs
FORMAL_BUILD := $(BUILD)/formal
PROOFS ?= *

.PHONY: formal

formal:
	@python3 dv/formal/run_formal.py --jobs $(JOBS) --build $(FORMAL_BUILD) --proofs "$(PROOFS)"

# Targets and studies, outside CI
.PHONY: throughput accuracy accuracy-quick operating-point

# Full 273-PRB 8x8 64QAM job at 23 dB through tdm_top
throughput:
	@python3 dv/top/throughput.py --sim "$(SIM)"

# Hard-decision BER of the bit-true model against floating-point QRM-MLD
accuracy:
	@python3 dv/model/accuracy.py --full

accuracy-quick:
	@python3 dv/model/accuracy.py --quick

# Expansion constant and stage load at the sweep points
operating-point:
	@python3 dv/model/operating_point.py --full

# Deliberate test bugs, each applied to a copy of the tree and run against its unit's tests
.PHONY: mutants mutants-draw

mutants:
	@python3 scripts/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(JOBS)

mutants-draw:
	@bash scripts/mutants/draw.sh $(or $(COUNT),30)
