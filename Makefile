# ============================================================================
# Makefile : lint, tests, synthesis checks and mutants
# ============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := help

ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += --jobs=$(shell nproc)
endif
MAKEFLAGS += --output-sync=target --no-print-directory

include tools/tools.mk

.PHONY: help ci lint test test-unit test-top regress coverage formal elab \
        synth synth-slc pnr pnr-lec gates model measure coverage-report mutants mutants-ci \
        mutants-slc mutants-ci-home mutants-ci-slc tools-check clean FORCE

# ============================================================================
# Design
# ============================================================================

TOP          := cghn_top
BUILDS       := default min mid max
LIST_default := rtl/cghn.f
LIST_min     := rtl/cghn_min.f
LIST_mid     := rtl/cghn_mid.f
LIST_max     := rtl/cghn_max.f
SIM_LIST     := rtl/cghn_sim.f

# System cache slice, a block of its own with its own lists
SLC_TOP          := cghn_slc_top
SLC_LIST_default := rtl/slc/cghn_slc.f
SLC_LIST_min     := rtl/slc/cghn_slc_min.f
SLC_LIST_mid     := rtl/slc/cghn_slc_mid.f
SLC_LIST_max     := rtl/slc/cghn_slc_max.f
SLC_SIM_LIST     := rtl/slc/cghn_slc_sim.f

MACROS       := fakeram7_256x256 fakeram_512x8 fakeregfile_64x64
MACRO_STUBS  := $(MACROS:%=syn/stubs/%.sv)

# Parameter defines of a build, as its list's +define+ lines give them
# $(call list_defines,list,build)
list_defines = $(if $1,$(shell sed -n \
  's/^[[:space:]]*\(+define+[^[:space:]]*\).*/\1/p' $1 2>/dev/null),\
  +define+UNKNOWN_BUILD_$2)
build_defines     = $(call list_defines,$(LIST_$1),$1)
slc_build_defines = $(call list_defines,$(SLC_LIST_$1),$1)

# Files that the lists name, nested lists included, and that are missing
FLIST_MISSING = awk ' \
  function walk(list,    status, line, words, count, i, probe) { \
    while ((status = (getline line < list)) > 0) { \
      sub(/\/\/.*/, "", line); \
      count = split(line, words); \
      for (i = 1; i <= count; i++) { \
        if (words[i] == "-f" || words[i] == "-F") { walk(words[++i]); continue } \
        if (words[i] ~ /^-(y|I|top|-top|G)$$/) { i++; continue } \
        if (words[i] ~ /^[-+]/) continue; \
        if ((getline probe < words[i]) < 0) print words[i]; \
        close(words[i]) \
      } \
    } \
    if (status < 0) print list; \
    close(list) \
  } \
  BEGIN { for (i = 1; i < ARGC; i++) walk(ARGV[i]) }'
list_missing = $(strip $(shell $(FLIST_MISSING) $1))

# Files of a build and of the simulation list that are missing
build_missing     = $(call list_missing,$(LIST_$1) $(SIM_LIST))
slc_build_missing = $(call list_missing,$(SLC_LIST_$1) $(SLC_SIM_LIST))

# Stop a target whose input files are missing
# $(call require,label,missing files)
define require
	@missing="$(strip $2)"; \
	if [ -n "$$missing" ]; then \
	  echo "$1: FAILED, missing: $$missing"; \
	  exit 1; \
	fi
endef

# ============================================================================
# Help
# ============================================================================

help:
	@echo "make ci                    formal, lint, elab, test, CI mutants and coverage, as CI runs them"
	@echo "make lint                  Verilator and slang on every shipped build"
	@echo "make test                  unit and top-level tests in both simulators"
	@echo "make test-unit             unit testbenches only"
	@echo "make test-top              top-level tests only"
	@echo "make regress               random tests on many seeds, outside CI"
	@echo "make coverage              line, branch and cover-point coverage of the RTL"
	@echo "make coverage-report-home  the home node's coverage against its target"
	@echo "make coverage-report-slc   the slice's coverage against its target"
	@echo "make formal                formal proofs"
	@echo "make elab                  synthesis lint of every shipped build"
	@echo "make synth                 synthesis and timing of the full-size design"
	@echo "make synth-slc             synthesis and timing of the system cache slice"
	@echo "make pnr                   place and route"
	@echo "make pnr-lec               equivalence of the last layout alone"
	@echo "make gates                 netlist of make pnr: reset from X and one test"
	@echo "make model                 protocol models"
	@echo "make mutants               every row of the mutant table"
	@echo "make mutants-slc           every row of the slice's mutant table"
	@echo "make mutants-ci            the mutant rows of both tables marked for CI"
	@echo "make mutants-ci-slc        the slice's mutant rows marked for CI"
	@echo "make measure               the measured targets, one figure a line"
	@echo "make tools-check           the tools that CI needs, with their versions"
	@echo "Options: TEST=name, SIMS='verilator fourstate', TEST_TIMEOUT=seconds"

# ============================================================================
# CI
# ============================================================================

MUTANT_TABLE   := dv/mutants.tsv

# The proofs run first, alone, because all of them start at once under one
# time limit. Every other check runs in one make, so that the long model
# builds start at once and a test that a mutant names runs once. The test
# count is printed again last, so that it closes the output.
ci:
	@mkdir -p build; \
	status=0; \
	$(MAKE) formal 2>&1 | tee build/ci_formal.log || status=1; \
	$(MAKE) --keep-going lint elab test \
	  $(if $(call mutant_rows,ci),mutants-ci) 2>&1 | tee build/ci_test.log || status=1; \
	if ! $(MAKE) coverage-report-home; then \
	  if $(KNOWN_NAMES) | grep -qx coverage; then \
	    echo "coverage: below target, listed in $(KNOWN_FAIL) as a known issue"; \
	  else \
	    status=1; \
	  fi; \
	fi; \
	if ! $(MAKE) coverage-report-slc; then \
	  if $(KNOWN_NAMES) | grep -qx slc:coverage; then \
	    echo "coverage slc: below target, listed in $(SLC_KNOWN_FAIL) as a known issue"; \
	  else \
	    status=1; \
	  fi; \
	fi; \
	grep -E '^[0-9]+ passed, [0-9]+ failed' build/ci_test.log | tail -n 1 || status=1; \
	exit $$status

tools-check:
	@status=0; \
	for tool in $(VERILATOR) $(SLANG) $(TOOLS_CI) sby yosys g++ make; do \
	  if ! command -v $$tool > /dev/null; then \
	    echo "tools-check: $$tool is not installed"; status=1; \
	  fi; \
	done; \
	exit $$status
	@for tool in $(VERILATOR) $(SLANG); do \
	  $$tool --version | head -n 1; \
	done
	@$(foreach tool,$(TOOLS_ALL),! command -v $(tool) > /dev/null \
	  || $(call TOOL_VERSION,$(tool));)

# ============================================================================
# Lint
# ============================================================================

VERILATOR := verilator
SLANG     := slang
LINT_DIR  := build/lint

VL_LINT_FLAGS := --lint-only -Wall --timescale 1ns/1ps rtl/lint.vlt

# slang warnings, all on but these:
#   unused-package-*  The package holds the types and widths of every build,
#                     and one build or unit uses only some of them.
#   unused-def        Small builds map every array to flops, and the macro
#                     models in the simulation list then go unused.
#   useless-cast      A cast to a parameter width does nothing at some
#                     parameter values and is needed at others.
#   sign-compare,     Loop indices and parameters are int, and comparing or
#   sign-conversion   casting them to unsigned widths is intended. Verilator
#                     checks the widths.
#   case-enum-explicit  A case over a state with no default leaves the states
#                     it does not name unchanged, which is intended.
SLANG_FLAGS := --timescale 1ns/1ps --error-limit 0 -Weverything -Werror \
               -Wno-unused-package-parameter \
               -Wno-unused-package-subroutine \
               -Wno-unused-package-typedef \
               -Wno-unused-def \
               -Wno-useless-cast \
               -Wno-sign-compare \
               -Wno-sign-conversion \
               -Wno-case-enum-explicit

LINT_TARGETS     := $(BUILDS:%=lint-%)
SLC_LINT_TARGETS := $(BUILDS:%=lint-slc-%)
LOG_LINES        := 40

.PHONY: $(LINT_TARGETS) $(SLC_LINT_TARGETS)

lint: $(LINT_TARGETS) $(SLC_LINT_TARGETS)
	@echo "lint: every build is clean"

# Verilator and slang on one build of a block
# $(call lint_build,label,top module,missing files,sources,log name)
define lint_build
	@mkdir -p $(LINT_DIR)
	$(call require,$1,$3)
	@sources="$(strip $4)"; \
	status=0; \
	$(VERILATOR) $(VL_LINT_FLAGS) --top-module $2 $$sources \
	  > $(LINT_DIR)/$5.verilator.log 2>&1 || status=1; \
	$(SLANG) $(SLANG_FLAGS) --top $2 $$sources \
	  > $(LINT_DIR)/$5.slang.log 2>&1 || status=1; \
	if [ $$status -eq 0 ]; then \
	  echo "$1: clean"; \
	else \
	  head -n $(LOG_LINES) $(LINT_DIR)/$5.verilator.log; \
	  head -n $(LOG_LINES) $(LINT_DIR)/$5.slang.log; \
	  echo "$1: FAILED, logs in $(LINT_DIR)/$5.*.log"; \
	  exit 1; \
	fi
endef

$(LINT_TARGETS): lint-%:
	$(call lint_build,lint $*,$(TOP),$(call build_missing,$*),\
	  $(call build_defines,$*) -f $(SIM_LIST),$*)

$(SLC_LINT_TARGETS): lint-slc-%:
	$(call lint_build,lint slc $*,$(SLC_TOP),$(call slc_build_missing,$*),\
	  $(call slc_build_defines,$*) -f $(SLC_SIM_LIST),slc.$*)

# ============================================================================
# Tests
# ============================================================================

TEST_DIR     := build/test
SIMS         ?= verilator fourstate
TEST_TIMEOUT ?= 300
TEST         ?=

UNIT_LISTS     := $(wildcard dv/unit/*/tb_*.f)
SLC_UNIT_LISTS := $(wildcard dv/slc/unit/*/tb_*.f)
UNIT_TESTS     := $(basename $(notdir $(UNIT_LISTS)))
SLC_UNIT_TESTS := $(basename $(notdir $(SLC_UNIT_LISTS)))
unit_list       = $(filter %/$1.f,$(UNIT_LISTS) $(SLC_UNIT_LISTS))

TOP_TB       := tb_cghn_top
TOP_TB_LIST  := dv/tb/tb_cghn_top.f
TOP_TESTS    := dv/tests/top.list
KNOWN_FAIL   := dv/tests/known_fail.list

SLC_TB         := tb_cghn_slc_top
SLC_TB_LIST    := dv/slc/tb/tb_cghn_slc_top.f
SLC_TESTS      := dv/slc/tests/top.list
SLC_KNOWN_FAIL := dv/slc/tests/known_fail.list

# Names of the known failures, one a line; the slice's carry the prefix slc:
KNOWN_NAMES   = { sed 's/\#.*//' $(KNOWN_FAIL) 2>/dev/null | awk 'NF { print $$1 }'; \
                  sed 's/\#.*//' $(SLC_KNOWN_FAIL) 2>/dev/null \
                    | awk 'NF { print "slc:" $$1 }'; }

# One run a line of a test list, named test.build.seed. A seed range
# (first-last) gives one run a seed.
# $(call list_runs,test list)
list_runs = $(shell awk ' \
  { sub(/#.*/, "") } \
  NF == 0 { next } \
  { first = $$2; last = $$2; if (split($$2, range, "-") == 2) { first = range[1]; last = range[2] } } \
  NF > 3 || $$2 !~ /^[0-9]+(-[0-9]+)?$$/ || first + 0 > last + 0 \
    || ($$3 != "" && $$3 !~ /^(default|min|mid|max)$$/) \
    { print "unparsed-line-" NR ".default.0"; next } \
  { for (seed = first + 0; seed <= last + 0; seed++) \
      print $$1 "." ($$3 == "" ? "default" : $$3) "." seed }' $1 2>/dev/null)

TOP_RUNS := $(call list_runs,$(TOP_TESTS))
SLC_RUNS := $(call list_runs,$(SLC_TESTS))

run_test_name = $(firstword $(subst ., ,$1))
run_build     = $(word 2,$(subst ., ,$1))
run_seed      = $(word 3,$(subst ., ,$1))

ALL_UNIT_TESTS     := $(UNIT_TESTS)
ALL_TOP_RUNS       := $(TOP_RUNS)
ALL_SLC_UNIT_TESTS := $(SLC_UNIT_TESTS)
ALL_SLC_RUNS       := $(SLC_RUNS)

# A name picks runs of both blocks; slc:NAME picks the slice's alone.
ifneq ($(TEST),)
SLC_TEST       := $(patsubst slc:%,%,$(TEST))
HOME_TEST      := $(filter-out slc:%,$(TEST))
UNIT_TESTS     := $(filter $(HOME_TEST) $(addprefix tb_,$(HOME_TEST)),$(UNIT_TESTS))
SLC_UNIT_TESTS := $(filter $(SLC_TEST) $(addprefix tb_,$(SLC_TEST)),$(SLC_UNIT_TESTS))
TOP_RUNS       := $(foreach run,$(TOP_RUNS),$(if $(filter $(HOME_TEST),$(run) \
                    $(call run_test_name,$(run))),$(run)))
SLC_RUNS       := $(foreach run,$(SLC_RUNS),$(if $(filter $(SLC_TEST),$(run) \
                    $(call run_test_name,$(run))),$(run)))
endif

UNIT_RESULTS     := $(foreach sim,$(SIMS),$(UNIT_TESTS:%=$(TEST_DIR)/$(sim)/unit/%.result))
SLC_UNIT_RESULTS := $(foreach sim,$(SIMS),$(SLC_UNIT_TESTS:%=$(TEST_DIR)/$(sim)/unit/%.result))
TOP_RESULTS      := $(foreach sim,$(SIMS),$(TOP_RUNS:%=$(TEST_DIR)/$(sim)/top/%.result))
SLC_RESULTS      := $(foreach sim,$(SIMS),$(SLC_RUNS:%=$(TEST_DIR)/$(sim)/slc/%.result))

# The largest builds take longest to build and run, so their runs are asked
# for first and their models start building at once.
COST_ORDER   := max mid default min
ORDERED_TOP  := $(foreach build,$(COST_ORDER),$(foreach result,$(TOP_RESULTS) $(SLC_RESULTS),\
                  $(if $(filter $(build),$(call run_build,$(notdir $(result)))),$(result))))

# Verilator
VL_DIR           := $(TEST_DIR)/verilator
VL_BUILD_JOBS    ?= 2
# The home node's max model is the longest build by far and is given a job
# a core.
VL_MAX_BUILD_JOBS ?= 8
VL_BUILD_TIMEOUT ?= 2400
VL_UNIT_SEED     := 1

# The per-cycle code of a model and the runtime library are compiled at
# -O1, because unoptimised the largest build runs past the test limit. -O1
# runs the model as fast as -Os and compiles in less time. The run-once code
# (initial values and coverage set-up) is half of the C++ and stays
# unoptimised to keep the build short, and so does any file past VL_BIG_CPP:
# the test sequences of the top-level testbench form one coroutine of 8 to
# 10 MB, which takes the compiler over 20 minutes at -O1 and runs rarely.
# Files are compiled one by one so that the size test sees each of them.
# Every other file takes the precompiled header of its level, because the
# model's class header reaches 6 MB at the max build and parsing it again
# costs a small file ten times its own compile. A file past VL_BIG_CPP
# cannot take the -O1 image, so it reads the header as text.
VL_OPT_FAST      ?= -O1
VL_OPT_SLOW      ?= -O0
VL_OPT_GLOBAL    ?= -O1
VL_BIG_CPP       ?= 4M
VL_TEST_FLAGS    := --binary --timing --assert --coverage-line --coverage-user \
                    --x-assign unique --x-initial unique --timescale 1ns/1ps \
                    -Wno-fatal -Wno-lint -Wno-style \
                    --output-groups 0 \
                    -MAKEFLAGS "OPT_FAST='\$$(if \$$(shell find \$$< -size +$(VL_BIG_CPP)),$(VL_OPT_SLOW),$(VL_OPT_FAST))' \
                    VK_PCH_I_FAST='\$$(if \$$(shell find \$$< -size +$(VL_BIG_CPP)),,-include \$$(VK_PCH_H).fast)' \
                    OPT_SLOW=$(VL_OPT_SLOW) OPT_GLOBAL=$(VL_OPT_GLOBAL)"

vl_run_flags      = +verilator+seed+$1 +verilator+rand+reset+2 \
                    +verilator+coverage+file+$(VL_DIR)/coverage/$2.dat

# Four-state simulator
FS_DIR           := $(TEST_DIR)/fourstate
FS_UNIT_SEED     := 1

# Run one test and write one result line:
# status, simulator, kind, run, test, reason.
# $(call run_test,command,pass text,run,test,model status file,lists)
define run_test
	@mkdir -p $(@D)
	@log=$(@:.result=.log); \
	sim=$(word 3,$(subst /, ,$@)); \
	kind=$(word 4,$(subst /, ,$@)); \
	model="$(strip $5)"; \
	missing="$(if $(strip $6),$(call list_missing,$6))"; \
	case $4 in \
	  unparsed-line-*) reason="could not run, unparsed line in $(TOP_TESTS)" ;; \
	  *) reason= ;; \
	esac; \
	if [ -n "$$reason" ]; then \
	  :; \
	elif [ -n "$$missing" ]; then \
	  reason="could not run, missing $$missing"; \
	elif [ -n "$$model" ] && [ "$$(cat $$model)" != ok ]; then \
	  reason="could not run, $$(cat $$model)"; \
	else \
	  rc=0; \
	  timeout --kill-after=10 $(TEST_TIMEOUT) $1 > $$log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
	    reason="time-out after $(TEST_TIMEOUT) s"; \
	  elif [ $$rc -ne 0 ]; then \
	    reason="exit code $$rc"; \
	  elif ! grep -q '$2' $$log; then \
	    reason="no $2 line"; \
	  fi; \
	fi; \
	status=$$([ -z "$$reason" ] && echo PASS || echo FAIL); \
	printf '%s\t%s\t%s\t%s\t%s\t%s\n' $$status $$sim $$kind $3 $4 \
	  "$${reason:--}" > $@
endef

# Build one model and write ok or the reason it failed into the .model file.
# $(call model_build,build command,lists)
define model_build
	@mkdir -p $(@D)
	@missing="$(if $(strip $2),$(call list_missing,$2))"; \
	if [ -n "$$missing" ]; then \
	  echo "missing $$missing" > $@; \
	elif $1 > $(@:.model=.build.log) 2>&1; then \
	  echo ok > $@; \
	else \
	  echo "build error, see $(@:.model=.build.log)" > $@; \
	fi
endef

# Verilator runs its own make, outside this one's job slots.
# $(call vl_build,top module,sources,lists,build jobs or nothing)
vl_build = $(call model_build,env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
             timeout --kill-after=10 $(VL_BUILD_TIMEOUT) $(VERILATOR) \
             $(VL_TEST_FLAGS) --build-jobs $(or $(strip $4),$(VL_BUILD_JOBS)) \
             --top-module $1 -Mdir $(@:.model=.obj) -o $1 $2,$3)

# The home node's max model in Verilator takes most of the build limit, and
# its runs come last and take minutes each, so when a list holds them the
# slice's models start only after those runs, to leave them the machine.
SLC_AFTER := $(strip $(foreach result,$(TOP_RESULTS),$(if $(and \
               $(findstring /verilator/top/,$(result)),$(findstring .max.,$(result))),$(result))))

# Parts of a top-level run, for the recipes below
top_name  = $(call run_test_name,$*)
top_build = $(call run_build,$*)
top_seed  = $(call run_seed,$*)
top_args  = +test=$(top_name) +seed=$(top_seed)
top_lists = $(LIST_$(top_build)) $(TOP_TB_LIST)
slc_lists = $(SLC_LIST_$(top_build)) $(SLC_TB_LIST)

# Commands of one run
vl_unit_build = $(call vl_build,$*,-f $(call unit_list,$*),$(call unit_list,$*))
vl_top_build  = $(call vl_build,$(TOP_TB),$(call build_defines,$*) \
                  -f $(TOP_TB_LIST),$(LIST_$*) $(TOP_TB_LIST),\
                  $(if $(filter max,$*),$(VL_MAX_BUILD_JOBS)))
vl_unit_run   = $(VL_DIR)/unit/$*.obj/$* +seed=$(VL_UNIT_SEED) \
                  $(call vl_run_flags,$(VL_UNIT_SEED),unit.$*)
vl_top_run    = $(VL_DIR)/top/$(top_build).obj/$(TOP_TB) $(top_args) \
                  $(call vl_run_flags,$(top_seed),top.$*)
fs_unit_run   = $(call SIM_RUN,$*,-f $(call unit_list,$*) +seed=$(FS_UNIT_SEED),\
                  $(FS_UNIT_SEED),$(FS_DIR)/cache/$*)
fs_top_run    = $(call SIM_RUN,$(TOP_TB),$(call build_defines,$(top_build)) \
                  -f $(TOP_TB_LIST) $(top_args),$(top_seed),\
                  $(FS_DIR)/cache/top.$(top_build))
vl_slc_build  = $(call vl_build,$(SLC_TB),$(call slc_build_defines,$*) \
                  -f $(SLC_TB_LIST),$(SLC_LIST_$*) $(SLC_TB_LIST))
vl_slc_run    = $(VL_DIR)/slc/$(top_build).obj/$(SLC_TB) $(top_args) \
                  $(call vl_run_flags,$(top_seed),slc.$*)
fs_slc_run    = $(call SIM_RUN,$(SLC_TB),$(call slc_build_defines,$(top_build)) \
                  -f $(SLC_TB_LIST) $(top_args),$(top_seed),\
                  $(FS_DIR)/cache/slc.$(top_build))

$(VL_DIR)/unit/%.model: FORCE
	$(vl_unit_build)

$(VL_DIR)/top/%.model: FORCE
	$(vl_top_build)

$(VL_DIR)/slc/%.model: FORCE | $(SLC_AFTER)
	$(vl_slc_build)

.SECONDEXPANSION:
.SECONDARY:

$(VL_DIR)/unit/%.result: $(VL_DIR)/unit/%.model FORCE
	@mkdir -p $(VL_DIR)/coverage
	$(call run_test,$(vl_unit_run),PASS,$*,$*,$<,)

$(VL_DIR)/top/%.result: $(VL_DIR)/top/$$(call run_build,$$*).model FORCE
	@mkdir -p $(VL_DIR)/coverage
	$(call run_test,$(vl_top_run),TEST PASSED,$*,$(top_name),$<,)

$(VL_DIR)/slc/%.result: $(VL_DIR)/slc/$$(call run_build,$$*).model FORCE
	@mkdir -p $(VL_DIR)/coverage
	$(call run_test,$(vl_slc_run),TEST PASSED,$*,$(top_name),$<,)

# Elaborate one four-state model, to tell a build error from a failing test
# $(call fs_build,top module,sources)
fs_build = $(call model_build,$(call SIM_ELAB,$1,$2),)

$(FS_DIR)/unit/%.model: FORCE
	$(call fs_build,$*,-f $(call unit_list,$*))

$(FS_DIR)/top/%.model: FORCE
	$(call fs_build,$(TOP_TB),$(call build_defines,$*) -f $(TOP_TB_LIST))

$(FS_DIR)/slc/%.model: FORCE | $(SLC_AFTER)
	$(call fs_build,$(SLC_TB),$(call slc_build_defines,$*) -f $(SLC_TB_LIST))

$(FS_DIR)/unit/%.result: $(FS_DIR)/unit/%.model FORCE
	@mkdir -p $(FS_DIR)/cache/$*
	$(call run_test,$(fs_unit_run),PASS,$*,$*,$<,$(call unit_list,$*))

$(FS_DIR)/top/%.result: $(FS_DIR)/top/$$(call run_build,$$*).model FORCE
	@mkdir -p $(FS_DIR)/cache/top.$(top_build)
	$(call run_test,$(fs_top_run),TEST PASSED,$*,$(top_name),$<,$(top_lists))

$(FS_DIR)/slc/%.result: $(FS_DIR)/slc/$$(call run_build,$$*).model FORCE
	@mkdir -p $(FS_DIR)/cache/slc.$(top_build)
	$(call run_test,$(fs_slc_run),TEST PASSED,$*,$(top_name),$<,$(slc_lists))

# Print every result and close with the counts. Known failures count apart,
# and a result that is missing counts as failed.
# $(call test_summary,result files,extra failure line,prefix of the counts)
define test_summary
	@known=$$($(KNOWN_NAMES) || true); \
	for result in $1; do \
	  if [ -s $$result ]; then cat $$result; \
	  else printf 'FAIL\t-\t-\t%s\t-\tcould not run\n' $$result; fi; \
	done | awk -F'\t' -v known="$$known" -v extra='$2' -v prefix='$3' ' \
	  BEGIN { split(known, names, " "); for (i in names) is_known[names[i]] = 1 } \
	  { \
	    label = ($$1 == "PASS") ? "pass" : "FAIL"; \
	    block = ($$3 == "slc") ? "slc:" : ""; \
	    if (is_known[block $$4] || is_known[block $$5]) { \
	      label = "known"; known_count++; \
	      if ($$1 == "PASS") $$6 = "passes now"; \
	    } else if ($$1 == "PASS") passed++; \
	    else failed++; \
	    printf "%-6s %-10s %-5s %-40s %s\n", label, $$2, $$3, $$4, \
	      ($$6 == "-" ? "" : $$6); \
	  } \
	  END { \
	    if (extra != "") { print "FAIL   " extra; failed++ } \
	    printf "%s%d known failures\n", prefix, known_count; \
	    printf "%s%d passed, %d failed\n", prefix, passed, failed; \
	    exit (failed > 0) \
	  }'
endef

# A full run needs the top-level list, and a named run needs a match.
top_list_error = $(if $(TEST),$(if $(strip $(UNIT_TESTS)$(SLC_UNIT_TESTS)$(TOP_RUNS)$(SLC_RUNS)),,\
                   no test matches TEST=$(TEST)),$(if $(wildcard $(TOP_TESTS)),,$(TOP_TESTS) \
                   is missing)$(if $(wildcard $(SLC_TESTS)),, $(SLC_TESTS) is missing))

test: $(ORDERED_TOP) $(UNIT_RESULTS) $(SLC_UNIT_RESULTS)
	$(call test_summary,$(UNIT_RESULTS) $(SLC_UNIT_RESULTS) $(TOP_RESULTS) \
	  $(SLC_RESULTS),$(top_list_error))

test-unit: $(UNIT_RESULTS) $(SLC_UNIT_RESULTS)
	$(call test_summary,$^,$(if $(TEST),$(top_list_error)))

test-top: $(ORDERED_TOP)
	$(call test_summary,$(TOP_RESULTS) $(SLC_RESULTS),$(top_list_error))

# ============================================================================
# Seed sweep
# ============================================================================

# The random tests on many seeds at every build, outside CI. The sweep list
# has the form of the top-level list and is run by the same rules.
REGRESS_TESTS     := dv/tests/regress.list
SLC_REGRESS_TESTS := dv/slc/tests/regress.list
REGRESS_SIMS      ?= verilator fourstate

regress:
	@$(MAKE) test-top TOP_TESTS=$(REGRESS_TESTS) SLC_TESTS=$(SLC_REGRESS_TESTS) \
	  SIMS="$(REGRESS_SIMS)"

# ============================================================================
# Coverage
# ============================================================================

COVERAGE_DIR      := build/coverage
COVERAGE_WAIVERS  := dv/coverage_waivers.txt
COVERAGE_TARGET   := 90
COVERAGE_SOURCES   = $(filter-out rtl/assert/% rtl/macro/%,$(filter %.sv,\
                       $(shell sed 's://.*::' $(LIST_default) 2>/dev/null)))
VERILATOR_COVERAGE := verilator_coverage
COVERAGE_RESULTS   := $(UNIT_TESTS:%=$(VL_DIR)/unit/%.result) \
                      $(TOP_RUNS:%=$(VL_DIR)/top/%.result)

# The slice is scored on its own files, runs and waivers. Its test plan
# lists no cover points.
SLC_COVERAGE_DIR     := $(COVERAGE_DIR)/slc
SLC_COVERAGE_WAIVERS := dv/slc/coverage_waivers.txt
SLC_COVERAGE_SOURCES  = $(filter-out rtl/slc/assert/%,$(filter rtl/slc/%.sv,\
                          $(shell sed 's://.*::' $(SLC_LIST_default) 2>/dev/null)))
SLC_COVERAGE_RESULTS := $(SLC_UNIT_TESTS:%=$(VL_DIR)/unit/%.result) \
                        $(SLC_RUNS:%=$(VL_DIR)/slc/%.result)

.PHONY: coverage-report-home coverage-report-slc

# Only passing runs count. The data of each run is named after its result.
coverage:
	@rm -rf $(VL_DIR)/coverage $(COVERAGE_DIR) $(COVERAGE_RESULTS) $(SLC_COVERAGE_RESULTS)
	@status=0; \
	$(MAKE) test SIMS=verilator || status=1; \
	$(MAKE) coverage-report || status=1; \
	exit $$status

# Both blocks are scored even when the first misses. The home node goes
# first, because its folder holds the slice's.
coverage-report:
	@status=0; \
	for block in home slc; do \
	  $(MAKE) coverage-report-$$block || status=1; \
	done; \
	exit $$status

coverage-report-home:
	$(call coverage_score,coverage,$(COVERAGE_DIR),$(COVERAGE_RESULTS),$(COVERAGE_WAIVERS),\
	  $(COVERAGE_SOURCES),top,)

coverage-report-slc:
	$(call coverage_score,coverage slc,$(SLC_COVERAGE_DIR),$(SLC_COVERAGE_RESULTS),\
	  $(SLC_COVERAGE_WAIVERS),$(SLC_COVERAGE_SOURCES),slc,--no-cover-points)

# Merge and score the data that the last test run left, of one block
# $(call coverage_score,label,folder,results,waivers,sources,kind of the
#   top-level runs,further report options)
define coverage_score
	@rm -rf $2
	@mkdir -p $2
	@status=0; \
	data=$$(cat $3 2>/dev/null | awk -F'\t' \
	  '$$1 == "PASS" { print "$(VL_DIR)/coverage/" $$3 "." $$4 ".dat" }' \
	  || true); \
	data=$$(for file in $$data; do [ -s $$file ] && echo $$file; done || true); \
	if [ -z "$$data" ]; then \
	  echo "$1: FAILED, no passing run left coverage data"; exit 1; \
	fi; \
	echo "$1: $$(echo $$data | wc -w) passing runs merged"; \
	$(VERILATOR_COVERAGE) --write $2/merged.dat $$data \
	  > $2/merge.log 2>&1 \
	  && $(VERILATOR_COVERAGE) --write-info $2/merged.info \
	    $2/merged.dat >> $2/merge.log 2>&1 \
	  && $(VERILATOR_COVERAGE) --annotate $2/annotated \
	    $2/merged.dat >> $2/merge.log 2>&1 \
	  || { cat $2/merge.log; \
	       echo "$1: FAILED, the merge did not run"; exit 1; }; \
	scripts/coverage_report.py $2/merged.dat \
	  --waivers $(strip $4) --target $(COVERAGE_TARGET) \
	  --misses $2/misses.txt --sources $(strip $5) $7 \
	  --top-runs $$(echo "$$data" | grep -c '/$6\.' || true) \
	  | tee $2/report.txt || status=1; \
	if [ $$status -ne 0 ]; then \
	  echo "$1: FAILED, report in $2/report.txt"; exit 1; \
	fi; \
	echo "$1: met, report in $2/report.txt"
endef

# ============================================================================
# Measured targets
# ============================================================================

MEASURE_DIR     := build/measure
MEASURE_RUNS    := miss_latency:MISS_LATENCY throughput:THROUGHPUT \
                   stale_bits:STALE_PCT silent_cluster:FENCE_CYCLES
SLC_MEASURE_RUNS := hit_latency:HIT_LATENCY miss_latency:MISS_LATENCY \
                    throughput_hit:HIT_THROUGHPUT throughput_miss:MISS_THROUGHPUT

# The stale-bit measurement runs four walks of the scrubber over 2,048 sets,
# which is longer than a per-landing test may take.
MEASURE_TIMEOUT ?= 1800

# Each run of the four-state simulator prints its figure on one line, and a
# run that fails or prints none fails the target.
# $(call measure_runs,runs,testbench,testbench list,block label or nothing)
measure_runs = for run in $1; do \
	  test=$${run%%:*}; key=$${run\#\#*:}; log=$(MEASURE_DIR)/$(if $4,$4.)$$test.log; \
	  mkdir -p $(MEASURE_DIR)/cache.$(if $4,$4.)$$test; \
	  if timeout $(MEASURE_TIMEOUT) $(call SIM_RUN,$2,-f $3 \
	      +test=$$test +seed=1,1,$(MEASURE_DIR)/cache.$(if $4,$4.)$$test) > $$log 2>&1 \
	      && grep -q 'TEST PASSED' $$log && grep -q "^$$key" $$log; then \
	    echo "measure: $(if $4,$4 )$$(grep -m1 "^$$key" $$log)"; \
	  else \
	    echo "measure: FAILED $(if $4,$4 )$$test, see $$log"; \
	    grep -m1 "^$$key" $$log || true; \
	    status=1; \
	  fi; \
	done

measure:
	@mkdir -p $(MEASURE_DIR)
	@status=0; \
	$(call measure_runs,$(MEASURE_RUNS),$(TOP_TB),$(TOP_TB_LIST),); \
	$(call measure_runs,$(SLC_MEASURE_RUNS),$(SLC_TB),$(SLC_TB_LIST),slc); \
	exit $$status

# ============================================================================
# Formal proofs
# ============================================================================

formal:
	@if [ ! -f formal/run.sh ]; then \
	  echo "formal: FAILED, formal/run.sh is missing"; exit 1; \
	fi
	@bash formal/run.sh

# ============================================================================
# Synthesis lint
# ============================================================================

ELAB_DIR         := build/elab
ELAB_TARGETS     := $(BUILDS:%=elab-%)
SLC_ELAB_TARGETS := $(BUILDS:%=elab-slc-%)

.PHONY: $(ELAB_TARGETS) $(SLC_ELAB_TARGETS)

elab: $(ELAB_TARGETS) $(SLC_ELAB_TARGETS)
	@echo "elab: every build is clean"

# Synthesis lint of one build of a block
# $(call elab_build,label,top module,list,log name)
define elab_build
	@mkdir -p $(ELAB_DIR)
	$(call require,$1,$(call list_missing,$3))
	@if $(call SYN_LINT,$2,-f $3 $(MACRO_STUBS),$(MACROS)) \
	    > $(ELAB_DIR)/$4.log 2>&1; then \
	  echo "$1: clean"; \
	else \
	  head -n $(LOG_LINES) $(ELAB_DIR)/$4.log; \
	  echo "$1: FAILED, log in $(ELAB_DIR)/$4.log"; \
	  exit 1; \
	fi
endef

$(ELAB_TARGETS): elab-%:
	$(call elab_build,elab $*,$(TOP),$(LIST_$*),$*)

$(SLC_ELAB_TARGETS): elab-slc-%:
	$(call elab_build,elab slc $*,$(SLC_TOP),$(SLC_LIST_$*),slc.$*)

# ============================================================================
# Synthesis
# ============================================================================

FLOW_HOME     ?= /opt/orfs/flow
ASAP7_LIBS    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_DIR     := build/synth

# Slow corner, regular threshold voltage; macro libraries last
SYNTH_LIBS    := $(ASAP7_LIBS)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIBS)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIBS)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIBS)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIBS)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(MACROS:%=$(ASAP7_LIBS)/%.lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_SETTINGS = top=$(TOP) flist=$(LIST_default) sdc=syn/cghn.sdc \
                 out=$(SYNTH_DIR) threads=$(shell nproc) 'libs=$(SYNTH_LIBS)' \
                 'dont_use=$(SYNTH_DONT_USE)' 'blackboxes=$(MACROS)' \
                 'sources=$(MACRO_STUBS)'

# Cells, area and worst setup slack of a synthesis run; no slack fails.
# $(call synth_summary,folder)
synth_summary = awk ' \
  $$1 == "cells" { cells = $$2 } $$1 == "area" { area = $$2 } \
  $$1 == "worst" && $$2 == "slack" { slack = $$3 } \
  END { \
    printf "cells %s\narea %s um2\nworst setup slack %s ps\n", cells, area, slack; \
    exit (slack !~ /^-?[0-9.]+$$/ || slack < 0) }' $1/results.rpt

# $(call synth_build,label,top module,list,folder,settings)
define synth_build
	@mkdir -p $4
	$(call require,$1,$(call list_missing,$3) \
	  $(filter-out $(wildcard $(SYNTH_LIBS)),$(SYNTH_LIBS)))
	@echo "$1: $2, log in $4/synth.log"
	@$(call SYN_RUN,$5) > $4/synth.log 2>&1 \
	  || { tail -n $(LOG_LINES) $4/synth.log; exit 1; }
	@$(call synth_summary,$4) | tee $4/summary.txt \
	  || { echo "$1: FAILED, negative or missing slack, see" \
	         "$4/timing.rpt"; exit 1; }
	@echo "$1: met, reports in $4"
endef

synth:
	$(call synth_build,synth,$(TOP),$(LIST_default),$(SYNTH_DIR),$(SYNTH_SETTINGS))

# The system cache slice at its default build, from its own constraints
SLC_SYNTH_DIR := build/synth_slc
SLC_SYNTH_SETTINGS = top=$(SLC_TOP) flist=$(SLC_LIST_default) sdc=syn/slc/cghn_slc.sdc \
                     out=$(SLC_SYNTH_DIR) threads=$(shell nproc) 'libs=$(SYNTH_LIBS)' \
                     'dont_use=$(SYNTH_DONT_USE)' 'blackboxes=$(MACROS)' \
                     'sources=$(MACRO_STUBS)'

synth-slc:
	$(call synth_build,synth-slc,$(SLC_TOP),$(SLC_LIST_default),$(SLC_SYNTH_DIR),\
	  $(SLC_SYNTH_SETTINGS))

# ============================================================================
# Layout
# ============================================================================

# The full design is past 40,000 cells, so the layout takes the default build
# with a tracker of 16 entries, from the same SDC.
PNR_DIR      := build/pnr
PNR_LIST     := syn/cghn_pnr.f
PNR_SYNTH    := $(PNR_DIR)/synth
PNR_WORK     := $(abspath $(PNR_DIR)/flow)
PNR_RESULTS  := $(PNR_WORK)/results/asap7/cghn/base
PNR_REPORTS  := $(PNR_WORK)/reports/asap7/cghn/base
PNR_LEC      := $(PNR_DIR)/lec

# The machine is shared, so synthesis and the router run on two threads.
PNR_THREADS  := 2

# The reset synchronizer drives every clear, so it is synthesized apart and
# proved alone, and the proof of the design takes it as a box.
PNR_SETTINGS  = top=$(TOP) flist=$(PNR_LIST) sdc=syn/cghn.sdc \
                out=$(PNR_SYNTH) stages=$(PNR_SYNTH)/stages apart=cghn_rst_sync \
                threads=$(PNR_THREADS) 'libs=$(SYNTH_LIBS)' \
                'dont_use=$(SYNTH_DONT_USE)' 'blackboxes=$(MACROS)' \
                'sources=$(MACRO_STUBS)'

# The flow takes the netlist as it is and starts at floorplan.
PNR_VARIABLES = DESIGN_CONFIG=$(abspath syn/config.mk) \
                CGHN_NETLIST=$(abspath $(PNR_SYNTH)/netlist.v) \
                CGHN_SYN=$(abspath syn) \
                -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# Both steps of the equivalence, in the shell of the recipe that sets status
define pnr_equivalence
	echo "pnr: equivalence of synthesis, log in $(PNR_LEC)/rtl/lec.log"; \
	rm -rf $(PNR_LEC); mkdir -p $(PNR_LEC)/rtl/in $(PNR_LEC)/layout/in; \
	cp $(PNR_SYNTH)/netlist.v $(PNR_LEC)/rtl/in/net.v; \
	cp -r $(PNR_SYNTH)/stages $(PNR_LEC)/rtl/in/stages; \
	if [ -d $(PNR_SYNTH)/apart ]; then cp -r $(PNR_SYNTH)/apart $(PNR_LEC)/rtl/in/apart; fi; \
	if $(call LEC_RUN,$(PNR_LEC)/rtl,$(TOP),-f $(PNR_LIST) $(MACRO_STUBS),\
	    $(MACROS),$(SYNTH_LIBS),clk,rst_n) > $(PNR_LEC)/rtl/lec.log 2>&1; then \
	  echo "equivalence of synthesis: proved"; \
	else \
	  tail -n $(LOG_LINES) $(PNR_LEC)/rtl/lec.log; \
	  echo "equivalence of synthesis: FAILED"; status=1; \
	fi; \
	echo "pnr: equivalence of layout, log in $(PNR_LEC)/layout/lec.log"; \
	cp $(PNR_SYNTH)/netlist.v $(PNR_LEC)/layout/in/golden.v; \
	cp $(PNR_RESULTS)/6_final.v $(PNR_LEC)/layout/in/net.v; \
	if $(call LEC_NET,$(PNR_LEC)/layout,$(TOP),$(SYNTH_LIBS),clk) \
	    > $(PNR_LEC)/layout/lec.log 2>&1; then \
	  echo "equivalence of layout: proved"; \
	else \
	  tail -n $(LOG_LINES) $(PNR_LEC)/layout/lec.log; \
	  echo "equivalence of layout: FAILED"; status=1; \
	fi
endef

# The flow folder starts empty, because the flow takes the netlist for old.
# The routed netlist is proved equal to the RTL in two steps that chain: the
# synthesized netlist against the RTL, guided by the stages of synthesis, and
# the routed netlist against the synthesized one, register by register.
pnr:
	@rm -rf $(PNR_WORK)
	@mkdir -p $(PNR_SYNTH) $(PNR_RESULTS)
	@echo "pnr: synthesis of $(PNR_LIST), log in $(PNR_SYNTH)/synth.log"
	@$(call SYN_RUN,$(PNR_SETTINGS)) > $(PNR_SYNTH)/synth.log 2>&1 \
	  || { tail -n $(LOG_LINES) $(PNR_SYNTH)/synth.log; exit 1; }
	@$(call synth_summary,$(PNR_SYNTH)) || true
	@cp $(PNR_SYNTH)/netlist.v $(PNR_RESULTS)/1_2_yosys.v
	@cp syn/cghn.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr: layout, log in $(PNR_DIR)/flow.log"
	@$(call PNR_FLOW,$(PNR_WORK),$(PNR_VARIABLES) finish) \
	  > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -n $(LOG_LINES) $(PNR_DIR)/flow.log; exit 1; }
	@rm -f $(PNR_REPORTS)/cghn_summary.txt
	@$(call PNR_FLOW,$(PNR_WORK),$(PNR_VARIABLES) \
	  RUN_SCRIPT=$(abspath syn/layout_report.tcl) run) \
	  > $(PNR_DIR)/report.log 2>&1 || true
	@status=0; \
	if [ -s $(PNR_REPORTS)/cghn_summary.txt ]; then \
	  cp $(PNR_REPORTS)/cghn_summary.txt $(PNR_DIR)/summary.txt; \
	  cat $(PNR_DIR)/summary.txt; \
	  grep -qx 'layout: met' $(PNR_DIR)/summary.txt || status=1; \
	else \
	  tail -n $(LOG_LINES) $(PNR_DIR)/report.log; \
	  echo "layout: FAILED, no summary, see $(PNR_DIR)/report.log"; status=1; \
	fi; \
	$(pnr_equivalence); \
	exit $$status

# The equivalence alone, on the results of the last make pnr
pnr-lec:
	@test -s $(PNR_RESULTS)/6_final.v \
	  || { echo "pnr-lec: FAILED, no routed netlist, run make pnr"; exit 1; }
	@status=0; \
	$(pnr_equivalence); \
	exit $$status

# ============================================================================
# Netlist simulation
# ============================================================================

# The netlist that make pnr synthesized runs in the four-state simulator from
# unknown values: first the reset check of every control output, then one
# top-level test. The wrapper gives the netlist the ports of the RTL.
GATES_DIR      := build/gates
GATES_NETLIST  := $(PNR_SYNTH)/netlist.v
GATES_CELLS    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_TEST     := smoke_read_miss
GATES_SEED     := 1
GATES_SOURCES   = $(shell grep -h '^+define+' $(PNR_LIST)) +define+CGHN_GATES \
                  rtl/cghn_pkg.sv -f rtl/macro/macro_sim.f \
                  $(sort $(wildcard $(GATES_CELLS)/asap7sc7p5t_*_RVT_*.v)) \
                  $(GATES_DIR)/netlist.v dv/gates/cghn_top_gates.sv

gates:
	@test -s $(GATES_NETLIST) \
	  || { echo "gates: FAILED, no netlist in $(GATES_NETLIST), run make pnr"; exit 1; }
	@rm -rf $(GATES_DIR)
	@mkdir -p $(GATES_DIR)
	@sed 's/^module cghn_top(/module cghn_top_netlist(/' $(GATES_NETLIST) \
	  > $(GATES_DIR)/netlist.v
	@grep -v 'rtl/cghn_sim.f' $(TOP_TB_LIST) > $(GATES_DIR)/tb.f
	@status=0; \
	if $(call SIM_NETLIST,tb_cghn_gate_reset,$(GATES_SOURCES) \
	    dv/gates/tb_cghn_gate_reset.sv,$(GATES_SEED),$(GATES_DIR)/cache) \
	    > $(GATES_DIR)/reset.log 2>&1 && grep -q '^PASS' $(GATES_DIR)/reset.log; then \
	  echo "gates: control outputs known after reset from X"; \
	else \
	  tail -n $(LOG_LINES) $(GATES_DIR)/reset.log; \
	  echo "gates: reset from X FAILED, log in $(GATES_DIR)/reset.log"; status=1; \
	fi; \
	if $(call SIM_NETLIST,$(TOP_TB),$(GATES_SOURCES) -f $(GATES_DIR)/tb.f \
	    +test=$(GATES_TEST) +seed=$(GATES_SEED),$(GATES_SEED),$(GATES_DIR)/cache) \
	    > $(GATES_DIR)/$(GATES_TEST).log 2>&1 \
	    && grep -q '^TEST PASSED' $(GATES_DIR)/$(GATES_TEST).log; then \
	  echo "gates: $(GATES_TEST) passed on the netlist"; \
	else \
	  tail -n $(LOG_LINES) $(GATES_DIR)/$(GATES_TEST).log; \
	  echo "gates: $(GATES_TEST) FAILED, log in $(GATES_DIR)/$(GATES_TEST).log"; status=1; \
	fi; \
	exit $$status

# ============================================================================
# Models
# ============================================================================

model:
	@test -f model/run.sh || { echo "model: model/run.sh is missing"; exit 1; }
	bash model/run.sh

# ============================================================================
# Mutants
# ============================================================================

MUTANT_DIR       := build/mutants
MUTANT_SIM       := fourstate
SLC_MUTANT_TABLE := dv/slc/mutants.tsv
SLC_MUTANT_DIR   := $(MUTANT_DIR)/slc

# Tables and result folder of a block, home or slc; no block means both tables
mutant_tables = $(strip $(if $(filter slc,$1),,$(MUTANT_TABLE)) \
                  $(if $(filter home,$1),,$(SLC_MUTANT_TABLE)))
mutant_folder = $(if $(filter slc,$1),$(SLC_MUTANT_DIR),$(MUTANT_DIR))

# Row ids and the tests that they name; $1 is ci for the rows marked for CI,
# $2 the block
mutant_rows  = $(shell awk -F'\t' '$$1 !~ /^(\#|id$$)/ && NF >= 8 \
                 && ("$1" != "ci" || $$8 == "yes") { print $$1 }' \
                 $(call mutant_tables,$2) 2>/dev/null)
mutant_tests = $(shell awk -F'\t' '$$1 !~ /^(\#|id$$)/ && NF >= 8 \
                 && ("$1" != "ci" || $$8 == "yes") && $$6 != "-" { print $$6 }' \
                 $(call mutant_tables,$2) 2>/dev/null | sort -u)

# Unit testbenches and top-level runs of each block, whatever TEST picks
mutant_units_home := $(ALL_UNIT_TESTS)
mutant_units_slc  := $(ALL_SLC_UNIT_TESTS)
mutant_runs_home  := $(ALL_TOP_RUNS)
mutant_runs_slc   := $(ALL_SLC_RUNS)
mutant_kind_home  := top
mutant_kind_slc   := slc

# Four-state results of the tests that mutants of block $2 name, and names
# that match no test
mutant_results = $(strip $(foreach name,$1,$(if $(filter $(name),$(mutant_units_$2)),\
                   $(FS_DIR)/unit/$(name).result,$(foreach run,$(mutant_runs_$2),\
                   $(if $(filter $(name),$(call run_test_name,$(run))),\
                   $(FS_DIR)/$(mutant_kind_$2)/$(run).result)))))
mutant_unknown = $(strip $(foreach wanted,$1,$(if $(call mutant_results,$(wanted),$2),,$(wanted))))

# Every test that a mutant names has to pass first, or a kill means nothing.
# The named results are prerequisites, so a make that runs the tests as well
# runs each of them once.
# $(call run_mutants,rows,tests,summary options,block)
define run_mutants
	@if [ -z "$(strip $1)" ]; then \
	  echo "mutants: no row to run in $(call mutant_tables,$4)"; exit 1; \
	fi
	$(call test_summary,$(call mutant_results,$2,$4),$(if $(call mutant_unknown,$2,$4),no test \
	  matches $(call mutant_unknown,$2,$4)),mutant tests: ) \
	  || { echo "mutants: a named test fails on the design itself"; exit 1; }
	@$(MAKE) $(patsubst %,$(call mutant_folder,$4)/%.status,$1) || true
	@MUTANT_TABLE=$(call mutant_tables,$4) MUTANT_DIR=$(call mutant_folder,$4) \
	  scripts/mutant_run.sh --summary $3 $1
endef

mutants: $(call mutant_results,$(call mutant_tests,all,home),home)
	$(call run_mutants,$(call mutant_rows,all,home),$(call mutant_tests,all,home),--record,home)

mutants-slc: $(call mutant_results,$(call mutant_tests,all,slc),slc)
	$(call run_mutants,$(call mutant_rows,all,slc),$(call mutant_tests,all,slc),--record,slc)

# The rows of each block run apart, so that under --keep-going a failure in
# one block still leaves the other's result.
mutants-ci: $(if $(call mutant_rows,ci,home),mutants-ci-home) \
            $(if $(call mutant_rows,ci,slc),mutants-ci-slc)
	@if [ -z "$(strip $(call mutant_rows,ci))" ]; then \
	  echo "mutants: no row is marked for CI"; exit 1; \
	fi

mutants-ci-home: $(call mutant_results,$(call mutant_tests,ci,home),home)
	$(call run_mutants,$(call mutant_rows,ci,home),$(call mutant_tests,ci,home),,home)

mutants-ci-slc: $(call mutant_results,$(call mutant_tests,ci,slc),slc)
	$(call run_mutants,$(call mutant_rows,ci,slc),$(call mutant_tests,ci,slc),,slc)

$(MUTANT_DIR)/%.status: FORCE
	@MUTANT_TABLE=$(MUTANT_TABLE) MUTANT_DIR=$(MUTANT_DIR) \
	  MUTANT_SIM=$(MUTANT_SIM) MUTANT_TIMEOUT=$(TEST_TIMEOUT) \
	  scripts/mutant_run.sh $*

$(SLC_MUTANT_DIR)/%.status: FORCE
	@MUTANT_TABLE=$(SLC_MUTANT_TABLE) MUTANT_DIR=$(SLC_MUTANT_DIR) \
	  MUTANT_SIM=$(MUTANT_SIM) MUTANT_TIMEOUT=$(TEST_TIMEOUT) \
	  scripts/mutant_run.sh $*

# ============================================================================
# Housekeeping
# ============================================================================

clean:
	rm -rf $(LINT_DIR) $(TEST_DIR) $(ELAB_DIR) $(SYNTH_DIR) $(SLC_SYNTH_DIR) $(MUTANT_DIR) \
	  $(COVERAGE_DIR) $(PNR_DIR) $(GATES_DIR)

FORCE:
