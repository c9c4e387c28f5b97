# Lesath-NPU make targets. Run from the repository root.
#   make lint   Verilator -Wall and slang on each shipped configuration, Verible format check
#   make test   every unit and top-level test (dv/run_tests.py), built with Verilator line and
#               user coverage (COVERAGE=0: without), data kept in build/test/ for make coverage;
#               ends with "N passed, N failed"
#   make elab   Yosys (read_slang) reads the design of each configuration and checks it,
#               and that every partition-wrapper output leaves a flop
#   make run    the directed 3x3 layer through the top level, printing cycles and figures
#   make perf   the requirements' performance measurements (top_perf*, front-camera) and the
#               workload table (top_wl_*)
#   make synth  front-camera through the stock OpenROAD flow (ASAP7): synthesis, then
#               timing before placement (syn/config.mk, syn/sta_synth.tcl)
#   make synth-dm  the same for driver-monitor
#   make synth-unit UNIT=<module>  one core-domain unit alone (driver-monitor), the same flow
#   make pnr [PART=<partition>]  layout of one partition of driver-monitor (syn/pnr.mk)
#   make pnr-smoke [PART=..]  the directed 3x3 layer with that partition's routed netlist
#   make formal SymbiYosys proofs of dv/formal/*/*.sby (doc/formal.rst), all files at once,
#               work in build/formal/
#   make coverage  merges and judges the coverage data of the last make test of this tree
#               against the requirements' figures (dv/coverage_report.py): make test coverage
#   make mutants  the mutation-testing table dv/mutants/mutants.tsv, each mutant on a copy of
#               the tree, against the unmutated verdicts of the last make test of this tree
#               (or a run of its own), work and results in build/mutants/ (MUT_BUILD)
#   make ci     what bash .ci/run runs: lint test elab coverage formal mutants
# Builds go to build/<target>/. JOBS (default: nproc) sets the parallel jobs of every target.

SHELL      := /bin/bash
CONFIGS    := fc dm
BUILD      := build
JOBS       ?= $(shell nproc)
# Top modules checked by lint and elab; each is read with the whole file list.
TOPS       ?= $(shell grep -v '^\s*\#' lint/tops.txt | grep -v '^\s*$$')
RTL_SRCS   := $(shell find rtl -name '*.v' | sort)
VERIBLE    := verible-verilog-format --flagfile lint/verible_format.flags

.PHONY: all ci lint lint-verilator lint-slang lint-format test elab run perf synth synth-dm \
  synth-fc synth-unit clean

all: lint test elab

ci: lint test elab coverage formal mutants

# lint runs all its checks in one pool, LINT_JOBS at a time, longest first: Verilator -Wall
# on each (configuration, top) pair, the tops of each configuration in the order of
# lint/tops.txt (lsn_npu, the longest check, first) with the configurations interleaved;
# then slang, one process per configuration with every top of lint/tops.txt (slang
# elaborates each --top with its default parameters, as one process per top did, and
# parses the file list once); then Verible's format check of every RTL file. Each check
# prints one line, and the tail of its output when it fails; any failure fails the
# target. lint-verilator, lint-slang and lint-format run one kind of check.
# elab runs its (configuration, top) checks ELAB_JOBS at a time (Yosys holds whole-chip
# netlists: JOBS, at most 4).
LINT_JOBS  ?= $(JOBS)
ELAB_JOBS  ?= $(shell n=$(JOBS); echo $$(( n < 4 ? n : 4 )))
PAIRS      := $(foreach c,$(CONFIGS),$(foreach t,$(TOPS),$(c):$(t)))
LINT_VL    := $(foreach t,$(TOPS),$(foreach c,$(CONFIGS),vl:$(c):$(t)))
LINT_SL    := $(foreach c,$(CONFIGS),sl:$(c):all)
LINT_FMT   := fmt:all:all
# one check of a pair, $(1): its label, $(2): the command; $$cfg and $$top are set
define run_pair
bash -c 'cfg=$${0%%:*}; top=$${0#*:}; out=$$( $(2) 2>&1 ); rc=$$?; \
  if [ $$rc -eq 0 ]; then echo "$(1) $$top ($$cfg): ok"; echo "$$out" | grep "^bnd_check" || true; \
  else echo "$(1) $$top ($$cfg): FAILED (exit $$rc)"; echo "$$out" | tail -n 60; exit 1; fi'
endef
# one lint check <kind>:<cfg>:<top> (see lint)
define lint_check
bash -c 'IFS=: read -r kind cfg top <<< "$$0"; case $$kind in \
  vl) what="verilator -Wall $$top ($$cfg)"; out=$$(verilator --lint-only -Wall \
    --Mdir $(BUILD)/lint/$$cfg-$$top lint/verilator_waivers.vlt -f rtl/lsn_$$cfg.f \
    --top-module $$top 2>&1);; \
  sl) what="slang, $(words $(TOPS)) tops of lint/tops.txt ($$cfg)"; out=$$(slang --single-unit \
    -q -f rtl/lsn_$$cfg.f $(foreach t,$(TOPS),--top $(t)) 2>&1);; \
  fmt) what="verible-verilog-format --verify on $(words $(RTL_SRCS)) RTL files"; out=$$(bad=0; \
    for f in $(RTL_SRCS); do $(VERIBLE) --verify $$f >/dev/null 2>&1 || \
    { echo "  not formatted: $$f"; bad=1; }; done; exit $$bad);; \
  *) what="lint check $$0"; out="unknown check kind"; false;; \
  esac; rc=$$?; \
  if [ $$rc -eq 0 ]; then echo "$$what: ok"; \
  else echo "$$what: FAILED (exit $$rc)"; echo "$$out" | tail -n 60; exit 1; fi'
endef

lint:
	@printf '%s\n' $(LINT_VL) $(LINT_SL) $(LINT_FMT) | xargs -P $(LINT_JOBS) -n 1 $(lint_check)

lint-verilator:
	@printf '%s\n' $(LINT_VL) | xargs -P $(LINT_JOBS) -n 1 $(lint_check)

lint-slang:
	@printf '%s\n' $(LINT_SL) | xargs -P $(LINT_JOBS) -n 1 $(lint_check)

lint-format:
	@printf '%s\n' $(LINT_FMT) | xargs -n 1 $(lint_check)

# make test builds every bench with coverage instrumentation and keeps each test's data and
# the manifest (verdicts, times, the sources' fingerprint) in TEST_BUILD; make coverage and
# make mutants read them from there.
TEST_BUILD ?= $(BUILD)/test
COVERAGE   ?= 1

test:
	python3 dv/run_tests.py -j $(JOBS) --build $(TEST_BUILD) $(if $(filter 1,$(COVERAGE)),--coverage)

# elab also checks the registered partition boundaries of each configuration
# (synthesis page, Registered partition boundaries): syn/elab.tcl checks a top that is a
# wrapper of syn/bnd_check.tcl's list right after its elaboration checks, on the design it
# read (read_slang is most of each check: 108 of 124 CPU s for lsn_npu, 69 of 74 for
# lsn_part_preside, driver-monitor), and the pair <cfg>:bnd checks the wrappers that are not
# tops here (none while lint/tops.txt names them all), so no wrapper is read twice. The
# checks start longest first: those of ELAB_LONG (the longest in the full run of commit
# d3669c2, in seconds at front-camera / driver-monitor: lsn_npu 375 / 134,
# lsn_part_preside 250 / 74, lsn_part_input 38 / 27, lsn_part_pcol 29 / 29, lsn_part_pmem
# 26 / 13), the configurations interleaved, then the others in the order of lint/tops.txt.
# One read_slang of a configuration with every top as a --top takes as long as the reads
# one by one (it elaborates each top's hierarchy apart), so each check keeps a process of
# its own.
ELAB_LONG  := lsn_npu lsn_part_preside lsn_part_input lsn_part_pcol lsn_part_pmem bnd
ELAB_ITEMS := $(foreach t,$(filter $(TOPS) bnd,$(ELAB_LONG)),$(foreach c,$(CONFIGS),$(c):$(t))) \
  $(filter-out $(foreach t,$(ELAB_LONG),$(foreach c,$(CONFIGS),$(c):$(t))),$(PAIRS))

elab:
	@mkdir -p $(BUILD)/elab; printf '%s\n' $(ELAB_ITEMS) | \
	  xargs -P $(ELAB_JOBS) -n 1 $(call run_pair,yosys elab,\
	  mkdir -p $(BUILD)/elab/bnd-$$cfg && if [ $$top = bnd ]; then \
	  LSN_CFG=$$cfg LSN_BND_DIR=$(BUILD)/elab/bnd-$$cfg LSN_BND_SKIP="$(TOPS)" \
	  yosys -q -l $(BUILD)/elab/$$cfg-bnd.log -c syn/bnd_check.tcl; \
	  else LSN_CFG=$$cfg LSN_TOP=$$top LSN_BND_DIR=$(BUILD)/elab/bnd-$$cfg \
	  yosys -q -l $(BUILD)/elab/$$cfg-$$top.log -c syn/elab.tcl; fi)

run:
	python3 dv/tests/run_top.py --config fc --build $(BUILD)/run --test directed --case dir3x3

# The performance targets of the requirements, measured in cycles at front-camera: the
# top_perf tests (three measurement sets side by side) and the workloads (top_wl_*), then
# the workload table and every measured figure (dv/tests/perf_table.py). PERF_JOBS tests at
# a time; any failing test or a missing figure fails the target.
PERF_JOBS ?= 3

perf:
	@rc=0; python3 dv/run_tests.py -k '^top_(perf|wl_)[a-z0-9_]*@fc$$' -j $(PERF_JOBS) \
	  --timeout 3600 --build $(BUILD)/perf || rc=1; \
	python3 dv/tests/perf_table.py $(BUILD)/perf || rc=1; exit $$rc

# Synthesis and timing in the stock OpenROAD flow, one configuration per target.
# Results, reports and logs: build/synth/<cfg>/{results,reports,logs}/asap7/lsn_npu_<cfg>/base.
# SYNTH_HIERARCHICAL=1 keeps the unit hierarchy (per-unit counts in synth_stat.txt).
# The flow reads a copy of the SDC in its results folder, so syn/lsn_npu.sdc and
# syn/lsn_unit.sdc find the crossing bounds through LSN_CDC_SDC (a command-line variable,
# in the recipes' environment), an absolute path.
FLOW_HOME          ?= /opt/orfs/flow
SYNTH_CORES        ?= 4
SYNTH_HIERARCHICAL ?= 1
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  NUM_CORES=$(SYNTH_CORES) SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL) \
  LSN_CDC_SDC=$(CURDIR)/syn/lsn_cdc.sdc

synth: synth-fc

synth-fc synth-dm: synth-%:
	@mkdir -p $(BUILD)/synth/$*
	cd $(BUILD)/synth/$* && $(ORFS) LSN_CFG=$* synth
	cd $(BUILD)/synth/$* && $(ORFS) LSN_CFG=$* run RUN_SCRIPT=$(CURDIR)/syn/sta_synth.tcl \
	  RUN_LOG_NAME_STEM=1_3_synth_sta
	@head -4 $(BUILD)/synth/$*/reports/asap7/lsn_npu_$*/base/synth_sta.rpt
	@grep '^crossing' $(BUILD)/synth/$*/reports/asap7/lsn_npu_$*/base/synth_sta.rpt
	@head -5 $(BUILD)/synth/$*/reports/asap7/lsn_npu_$*/base/synth_sta_norst.rpt

# One core-domain unit alone through the same flow settings, timed with syn/lsn_unit.sdc:
#   make synth-unit UNIT=lsn_idp [UNIT_CFG=dm]    work in build/synth-unit/<unit>-<cfg>/
UNIT     ?=
UNIT_CFG ?= dm

# syn/config.mk (frozen) sets WORK_HOME under the source tree's build/; the flow's work goes
# to $(BUILD) instead, so WORK_HOME is given on the command line, which overrides it.
UNIT_WORK = $(abspath $(BUILD))/synth-unit/$(UNIT)-$(UNIT_CFG)

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: name the module, UNIT=<module>"; exit 1; }
	@mkdir -p $(UNIT_WORK)
	cd $(UNIT_WORK) && $(ORFS) LSN_CFG=$(UNIT_CFG) LSN_TOP=$(UNIT) WORK_HOME=$(UNIT_WORK) synth
	cd $(UNIT_WORK) && $(ORFS) LSN_CFG=$(UNIT_CFG) LSN_TOP=$(UNIT) WORK_HOME=$(UNIT_WORK) \
	  run RUN_SCRIPT=$(CURDIR)/syn/sta_synth.tcl RUN_LOG_NAME_STEM=1_3_synth_sta
	@grep -v '^crossing' $(UNIT_WORK)/reports/asap7/$(UNIT)_$(UNIT_CFG)/base/synth_sta.rpt | head -5
	@grep '^crossing' $(UNIT_WORK)/reports/asap7/$(UNIT)_$(UNIT_CFG)/base/synth_sta.rpt || true
	$(if $(filter lsn_part_%,$(UNIT)),$(synth_unit_part))

# A partition wrapper (lsn_part_*) is timed a second time on the same netlist with the
# layout's constraints: the SDC_FILE of its line in syn/pnr_parts.txt (the bus partition:
# syn/lsn_part_bus.sdc), else syn/lsn_part.sdc (its port budgets referred to a partition
# flop), copied into the results folder, with the line's LSN_* variables (the files that
# SDC reads) as make pnr passes them: reports synth_sta_part*.rpt beside synth_sta*.rpt.
UNIT_RES = $(UNIT_WORK)/results/asap7/$(UNIT)_$(UNIT_CFG)/base
UNIT_SET = $(if $(filter lsn_part_%,$(UNIT)),$(shell python3 syn/pnr_report.py --work - \
  --part $(UNIT) --cfg $(UNIT_CFG) --settings))
UNIT_PART_SDC = $(or $(patsubst SDC_FILE=%,%,$(filter SDC_FILE=%,$(UNIT_SET))),syn/lsn_part.sdc)
define synth_unit_part
cp $(UNIT_PART_SDC) $(UNIT_RES)/1_synth_part.sdc
	cd $(UNIT_WORK) && $(ORFS) LSN_CFG=$(UNIT_CFG) LSN_TOP=$(UNIT) WORK_HOME=$(UNIT_WORK) \
	  $(filter LSN_%,$(UNIT_SET)) LSN_STA_SDC=1_synth_part.sdc LSN_STA_SUFFIX=_part \
	  run RUN_SCRIPT=$(CURDIR)/syn/sta_synth.tcl RUN_LOG_NAME_STEM=1_4_synth_sta_part
	@grep -v '^crossing' $(UNIT_WORK)/reports/asap7/$(UNIT)_$(UNIT_CFG)/base/synth_sta_part.rpt | \
	  head -5
	@grep '^crossing' $(UNIT_WORK)/reports/asap7/$(UNIT)_$(UNIT_CFG)/base/synth_sta_part.rpt || true
endef

# Layout of one partition in the stock flow (synthesis page, Layout), settings syn/pnr.mk,
# constraints syn/lsn_part.sdc: synthesis, floorplan with the macros placed, placement,
# clock tree, global and detailed route, the flow's final report, then syn/pnr_sta.tcl
# (setup and hold at both corners, unrouted nets) and one line of figures from
# syn/pnr_report.py, which fails the target on a missing report or a missed figure. A
# partition's own settings, with their reasons, are in syn/pnr_parts.txt; where they name a
# crossing report script (LSN_PNR_CDC: the bus partition, syn/pnr_cdc.tcl) it runs after
# syn/pnr_sta.tcl and syn/pnr_report.py requires its reports/pnr_cdc.rpt.
#   make pnr [PART=lsn_part_macgrp] [PNR_CFG=dm] [PNR_CORES=3]   work in build/pnr/<part>-<cfg>/
PART      ?= lsn_part_macgrp
PNR_CFG   ?= dm
PNR_CORES ?= 3
PNR_WORK   = $(CURDIR)/$(BUILD)/pnr/$(PART)-$(PNR_CFG)
# PART's own settings from syn/pnr_parts.txt (each with its reason there; part of the hash),
# values syn/<file> as absolute paths
PNR_SET    = $(shell python3 syn/pnr_report.py --work - --part $(PART) --cfg $(PNR_CFG) --settings)
PNR_CDC    = $(patsubst LSN_PNR_CDC=%,%,$(filter LSN_PNR_CDC=%,$(PNR_SET)))
PNR_ORFS   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk NUM_CORES=$(PNR_CORES) LSN_CFG=$(PNR_CFG) \
  LSN_PART=$(PART) LSN_PNR_WORK=$(PNR_WORK) $(PNR_SET)

.PHONY: pnr

pnr:
	@python3 syn/pnr_report.py --work - --part $(PART) --cfg $(PNR_CFG) --settings >/dev/null || \
	  { python3 syn/pnr_report.py --work - --part $(PART) --cfg $(PNR_CFG) --settings; exit 1; }
	@mkdir -p $(PNR_WORK)
	cd $(PNR_WORK) && $(PNR_ORFS) finish
	cd $(PNR_WORK) && $(PNR_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=7_pnr_sta
	$(if $(PNR_CDC),cd $(PNR_WORK) && $(PNR_ORFS) run RUN_SCRIPT=$(PNR_CDC) RUN_LOG_NAME_STEM=7_pnr_cdc)
	python3 syn/pnr_report.py --work $(PNR_WORK) --part $(PART) --cfg $(PNR_CFG)

# Netlist smoke test: the directed 3x3 layer through lsn_npu with the routed netlist of
# PART (make pnr's 6_final.v, ASAP7 cell models) in place of its RTL, checked by the
# scoreboard and tests/cases/check_case.py.
.PHONY: pnr-smoke

pnr-smoke:
	python3 dv/tests/run_top.py --config $(PNR_CFG) --build $(BUILD)/pnr-smoke/$(PART) \
	  --test directed --case dir3x3 --timeout 6000 \
	  --netlist $(PART)=$(PNR_WORK)/results/asap7/$(PART)_$(PNR_CFG)/base/6_final.v

# Formal proofs: every task of every dv/formal/<block>/<block>.sby, work folders in
# build/formal/<block>/. A missing tool, an error, a failed, undecided (UNKNOWN) or
# timed-out task, or a task without a PASS status fails the target.
FORMAL_SBY   := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_TOOLS := sby yosys yosys-smtbmc yices-smt2

.PHONY: formal

formal:
	@for t in $(FORMAL_TOOLS); do command -v $$t >/dev/null || \
	  { echo "formal: $$t not found"; exit 1; }; done; \
	test -n "$(FORMAL_SBY)" || { echo "formal: no .sby file in dv/formal"; exit 1; }; \
	printf '%s\n' $(FORMAL_SBY) | xargs -P $(JOBS) -n 1 bash -c '\
	  f=$$0; b=$$(basename $$f .sby); out=$(abspath $(BUILD))/formal/$$b; \
	  rm -rf $$out; mkdir -p $$out; msg="sby $$f"; bad=0; \
	  ( cd $$(dirname $$f) && sby -f $$b.sby --prefix $$out/$$b ) > $$out/sby.log 2>&1 || \
	    { msg="$$msg"$$'"'"'\n'"'"'"  sby failed (rc $$?), see $$out/sby.log"; bad=1; }; \
	  tasks=$$(cd $$(dirname $$f) && sby --dumptasks $$b.sby); \
	  for t in $${tasks:-_}; do \
	    d=$$out/$$b; [ "$$t" = _ ] || d=$$out/$${b}_$$t; \
	    st=$$(cut -d" " -f1 $$d/status 2>/dev/null); \
	    msg="$$msg"$$'"'"'\n'"'"'"  $$(basename $$d): $${st:-NO STATUS}"; \
	    [ "$$st" = PASS ] || bad=1; \
	  done; echo "$$msg"; exit $$bad' || { echo "formal: FAILED"; exit 1; }; \
	echo "formal: all tasks PASS"

# Coverage: make test (dv/run_tests.py --coverage) builds and runs every registered test with
# --coverage-line --coverage-user (one coverage file per bench run, in the test's folder) and
# writes TEST_BUILD/coverage_manifest.json; dv/coverage_report.py merges the data with
# verilator_coverage and reports RTL line and branch points and the cover points against the
# targets; exclusions with reasons in dv/coverage_waivers.txt, missed figures named in the
# known-issues list. It fails on data of another tree (the manifest's fingerprint of the
# sources), a partial run, a missed figure not in the list, or a report that cannot run.
# Test failures fail make test. The doc's test plan, section Coverage, has the figures.
.PHONY: coverage

coverage:
	@command -v verilator_coverage >/dev/null || \
	  { echo "coverage: verilator_coverage not found"; exit 1; }
	python3 dv/coverage_report.py --build $(TEST_BUILD)

# Mutation testing: the one-line RTL faults of dv/mutants/mutants.tsv (drawn once by
# dv/mutants/draw.py), each applied to a copy of the tree in $(MUT_BUILD)/<id>/tree and run
# against its unit's tests until the first failure, MUT_JOBS tests at a time over all mutants,
# each mutant's killer of an earlier run (dv/mutants/killers.txt) first; the unmutated
# verdicts, times and coverage data come from TEST_BUILD when they are of this tree. A test
# that runs out of time is no kill: a mutant left undecided by it is TIMEOUT and fails the
# target (test plan, Mutation testing).
MUT_BUILD ?= $(BUILD)/mutants
MUT_JOBS  ?= $(JOBS)

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --build $(MUT_BUILD) --baseline $(TEST_BUILD)/coverage_manifest.json \
	  -j $(MUT_JOBS)

clean:
	rm -rf $(BUILD)
