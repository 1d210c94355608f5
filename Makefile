# ============================================================================
# Makefile  Lint, test and build targets of Haworth-PSN
# ============================================================================

HW_ROOT := $(abspath .)
export HW_ROOT

BUILD   := build
BUILDS  := small large
PARAMS_small := -GMeshX=2 -GMeshY=2 -GSrams=16 -GFuseRecords=32
PARAMS_large := -GMeshX=4 -GMeshY=4 -GSrams=64 -GFuseRecords=128

JOBS    ?= $(shell nproc)
THREADS ?=
ONLY    ?= .
MUTANTS_ONLY ?= .
COVERAGE ?= 1

include tools/tools.mk

.PHONY: all lint test test-full test-team test-verilator test-verilator-top coverage model openocd formal formal-full formal-files synth synth-rtr synth-tile pnr mutants clean

all: lint test elab

# ============================================================================
# Lint
# ============================================================================

lint:
	@set -e; for build in $(BUILDS); do \
	  echo "lint: $$build"; \
	  verilator --lint-only -Wall rtl/lint.vlt -f rtl/hw_top.f -f dv/models/macros.f --top-module hw_top \
	    $(PARAMS_$$build); \
	  slang -q --top hw_top $(PARAMS_$$build) -f rtl/hw_top.f -f dv/models/macros.f; \
	done
	cc -fsyntax-only -std=c99 -Wall -Wextra -pedantic -x c sw/include/hw_regs.h

# ============================================================================
# Tests
# ============================================================================

# make test runs each test once, in the simulator that its row of
# dv/tests.list names, with one pool of cores for the builds and runs of
# both, the longest chains first. test-team and test-verilator run every test
# in one simulator, and test-full runs every test in both, the rows marked
# full included. Verilator builds each testbench once per parameter set and
# the team's simulator compiles each build once. The Verilator builds carry
# line, branch and user coverage unless COVERAGE=0, and make coverage reports
# the data of the Verilator runs of make test.
VERILATOR_TOP ?= ^(top_|path_|repair_|job_|share_|fence_|pace_)

COVERAGE_FLAG := $(if $(filter 1,$(COVERAGE)),--coverage)
THREADS_FLAG  := $(if $(THREADS),--threads $(THREADS))

test:
	python3 scripts/run_tests.py --sim listed --jobs $(JOBS) --only '$(ONLY)' $(COVERAGE_FLAG) \
	  $(THREADS_FLAG)

test-full:
	$(MAKE) --no-print-directory test-team test-verilator FULL=--full

test-team:
	python3 scripts/run_tests.py --sim team --jobs $(JOBS) --only '$(ONLY)' $(FULL) $(THREADS_FLAG)

test-verilator:
	python3 scripts/run_tests.py --sim verilator --jobs $(JOBS) --only '$(ONLY)' $(COVERAGE_FLAG) $(FULL)

test-verilator-top:
	python3 scripts/run_tests.py --sim verilator --jobs $(JOBS) --only '$(VERILATOR_TOP)' $(COVERAGE_FLAG)

# Line and branch coverage of rtl/ and the cover points of dv/cover, from
# the data that the Verilator runs of make test left. Fails below target, on a cover
# point never hit and on missing or stale data.
coverage:
	python3 scripts/coverage.py

# ============================================================================
# Models, proofs and the JTAG client
# ============================================================================

model:
	$(MAKE) -C model

# Each task of each proof file is a target of its own, so that make runs
# them in parallel. A task passes only when its status is PASS, and one that
# has not decided within FORMAL_TIMEOUT seconds is ended and fails. The bound
# keeps make formal within CI's time on 2 cores.
FORMAL_FILES := $(wildcard formal/*/*.sby)
FORMAL_TASKS = $(foreach file,$(FORMAL_FILES),\
  $(addprefix $(basename $(notdir $(file)))@,$(shell sby --dumptasks $(file))))
FORMAL_TIMEOUT      ?= 1200
FORMAL_FULL_TIMEOUT ?= 14400

# Inductions that do not decide within CI's bound, listed in the known issues:
# the router with all 8 VCs, the NI link and the scheduler's answer queues.
# make formal-full runs them with the longer bound, and make formal names
# them.
FORMAL_FULL := rtr_single@prove_full rtr_ni@prove sched@answers

formal: formal-files
	@for task in $(FORMAL_FULL); do echo "formal: $$task NOT RUN, in make formal-full"; done
	@mkdir -p $(BUILD)/formal
	@start=$$(date +%s); code=0; \
	$(MAKE) --no-print-directory -k -j $(JOBS) \
	  $(addprefix proof-,$(filter-out $(FORMAL_FULL),$(FORMAL_TASKS))) || code=$$?; \
	echo "formal: $$(( $$(date +%s) - start )) s wall"; exit $$code

formal-full: formal-files
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j $(JOBS) FORMAL_TIMEOUT=$(FORMAL_FULL_TIMEOUT) \
	  $(addprefix proof-,$(FORMAL_FULL))

formal-files:
	@command -v sby > /dev/null || { echo "formal: sby is not installed"; exit 1; }
	@test -n "$(FORMAL_FILES)" || { echo "formal: no proof files"; exit 1; }
	@for file in $(FORMAL_FILES); do \
	  test -n "$$(sby --dumptasks $$file)" || { echo "formal: no tasks in $$file"; exit 1; }; \
	done
	@for task in $(FORMAL_FULL); do \
	  echo "$(FORMAL_TASKS)" | tr ' ' '\n' | grep -qx "$$task" || { echo "formal: no task $$task"; exit 1; }; \
	done

# timeout ends the whole process group, solvers included
proof-%:
	@mkdir -p $(BUILD)/formal; name=$(firstword $(subst @, ,$*)); task=$(lastword $(subst @, ,$*)); \
	file=$$(ls formal/*/$$name.sby); start=$$(date +%s); \
	timeout -k 30 $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$$name-$$task $$file $$task \
	  > $(BUILD)/formal/$$name-$$task.log 2>&1; \
	rc=$$?; status=$$(cut -d' ' -f1 $(BUILD)/formal/$$name-$$task/status 2>/dev/null); \
	test $$rc -eq 124 && status=TIMEOUT; \
	echo "formal: $$name $$task $${status:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	test $$rc -eq 0 && test "$$status" = PASS

# ============================================================================
# Synthesis
# ============================================================================

# The large build, timed whole at the slow corner. Each unit is kept apart
# and reported on its own; units not yet instantiated are listed as absent.
SYNTH_UNITS := hw_access hw_sched hw_pdma hw_alloc hw_ni hw_rtr hw_scanhost \
               hw_mbist hw_bira hw_lrc hw_hub hw_tile

synth:
	$(SYNTH_CMD) $(PARAMS_large) $(addprefix -u ,$(SYNTH_UNITS)) \
	  hw_top rtl/hw_top.f syn/hw_top.sdc $(BUILD)/synth

synth-rtr:
	@mkdir -p $(BUILD)/syn/hw_rtr
	@printf -- '-f $${HW_ROOT}/rtl/common.f\n-f $${HW_ROOT}/rtl/rtr/rtr.f\n' > $(BUILD)/syn/hw_rtr/files.f
	tools/synth_block.sh hw_rtr $(BUILD)/syn/hw_rtr/files.f syn/hw_rtr.sdc $(BUILD)/syn/hw_rtr

# The LRC at the large build's 64 SRAMs and the MBIST, each alone
synth-tile:
	@set -e; for unit in lrc mbist; do \
	  mkdir -p $(BUILD)/syn/hw_$$unit; \
	  printf -- '-f $${HW_ROOT}/rtl/common.f\n-f $${HW_ROOT}/rtl/tile/%s.f\n' $$unit \
	    > $(BUILD)/syn/hw_$$unit/files.f; \
	done
	tools/synth_block.sh -GSrams=64 hw_lrc $(BUILD)/syn/hw_lrc/files.f syn/hw_tile_unit.sdc \
	  $(BUILD)/syn/hw_lrc
	tools/synth_block.sh hw_mbist $(BUILD)/syn/hw_mbist/files.f syn/hw_tile_unit.sdc \
	  $(BUILD)/syn/hw_mbist

# Every unit of both builds, laid out one by one from syn/layout and checked
# from its reports. Units without build parameters give the same netlist in
# both builds and are laid out once, in the small build. hw_ni_hub is the NI
# of the hub's controller port (with the SCAN packet buffer), and hw_tile is
# one cluster's tile whole, with its glue.
PNR_UNITS_small := hw_access hw_sched hw_pdma hw_alloc hw_ni hw_ni_hub hw_rtr \
                   hw_scanhost hw_mbist hw_bira hw_lrc hw_tile
PNR_UNITS_large := hw_access hw_sched hw_pdma hw_alloc hw_lrc hw_tile
PNR_JOBS        ?= 2
PNR_SKIP        ?=
PNR_ALL         := $(foreach build,$(BUILDS),$(addprefix $(BUILD)/pnr/$(build)/,$(PNR_UNITS_$(build))))

# PNR_SKIP names units left out of a run, in both builds, which make pnr
# lists as not run and the check leaves out. The largest units start first,
# so that the jobs that end last are short ones.
PNR_SIZE_ORDER  := hw_tile hw_rtr hw_sched hw_pdma hw_alloc hw_ni hw_ni_hub hw_lrc hw_bira \
                   hw_mbist hw_scanhost hw_access
PNR_FOLDERS     := $(foreach unit,$(filter-out $(PNR_SKIP),$(PNR_SIZE_ORDER)),\
                     $(filter %/$(unit),$(PNR_ALL)))
PNR_SKIPPED     := $(filter-out $(PNR_FOLDERS),$(PNR_ALL))

pnr:
	@for folder in $(PNR_SKIPPED); do echo "pnr: $$folder NOT RUN (PNR_SKIP)"; done
	@for folder in $(PNR_FOLDERS); do echo $$folder; done | \
	  xargs -P $(PNR_JOBS) -I {} sh -c 'mkdir -p {}; set -- $$(echo {} | tr / " "); \
	    $(PNR_CMD) $$4 $$3 {} > {}.log 2>&1; tail -n 2 {}.log'
	python3 scripts/check_layout.py $(PNR_FOLDERS)

openocd:
	bash dv/openocd/run.sh

mutants:
	python3 scripts/mutants.py run --sim team --jobs $(JOBS) --only '$(MUTANTS_ONLY)'

clean:
	rm -rf $(BUILD)
