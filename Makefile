# Lesath-NPU make targets. Run from the repository root.
#   make lint   Verilator -Wall and slang on each shipped configuration, Verible format check
#   make test   every unit and top-level test (dv/run_tests.py), ends with "N passed, N failed"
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
#   make formal SymbiYosys proofs of dv/formal/*/*.sby (doc/formal.rst), work in build/formal/
#   make mutants  the mutation-testing table dv/mutants/mutants.tsv, each mutant on a copy of
#               the tree, work and results in build/mutants/ (MUT_BUILD)
#   make coverage  every test of make test with Verilator line and user coverage, merged and
#               judged against the requirements' figures (dv/coverage_report.py)
# Builds go to build/<target>/.

SHELL      := /bin/bash
CONFIGS    := fc dm
BUILD      := build
JOBS       ?= $(shell nproc)
# Top modules checked by lint and elab; each is read with the whole file list.
TOPS       ?= $(shell grep -v '^\s*\#' lint/tops.txt | grep -v '^\s*$$')
RTL_SRCS   := $(shell find rtl -name '*.v' | sort)
VERIBLE    := verible-verilog-format --flagfile lint/verible_format.flags

.PHONY: all lint lint-verilator lint-slang lint-format test elab run perf synth synth-dm synth-fc \
  synth-unit clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

# lint and elab run their (configuration, top) checks side by side, LINT_JOBS at a time
# (elab, which holds whole-chip netlists in Yosys, ELAB_JOBS at a time); each check prints
# one line (and the boundary check its per-partition lines), and the tail of its output
# when it fails. Any failure fails the target.
LINT_JOBS  ?= $(JOBS)
ELAB_JOBS  ?= 4
PAIRS      := $(foreach c,$(CONFIGS),$(foreach t,$(TOPS),$(c):$(t)))
# one check of a pair, $(1): its label, $(2): the command; $$cfg and $$top are set
define run_pair
bash -c 'cfg=$${0%%:*}; top=$${0#*:}; out=$$( $(2) 2>&1 ); rc=$$?; \
  if [ $$rc -eq 0 ]; then echo "$(1) $$top ($$cfg): ok"; echo "$$out" | grep "^bnd_check" || true; \
  else echo "$(1) $$top ($$cfg): FAILED (exit $$rc)"; echo "$$out" | tail -n 60; exit 1; fi'
endef

lint-verilator:
	@printf '%s\n' $(PAIRS) | xargs -P $(LINT_JOBS) -n 1 $(call run_pair,verilator -Wall,\
	  verilator --lint-only -Wall --Mdir $(BUILD)/lint/$$cfg-$$top lint/verilator_waivers.vlt \
	  -f rtl/lsn_$$cfg.f --top-module $$top)

lint-slang:
	@printf '%s\n' $(PAIRS) | xargs -P $(LINT_JOBS) -n 1 $(call run_pair,slang,\
	  slang --single-unit -q -f rtl/lsn_$$cfg.f --top $$top)

lint-format:
	@echo "verible-verilog-format --verify on $(words $(RTL_SRCS)) RTL files"
	@bad=0; for f in $(RTL_SRCS); do \
	  $(VERIBLE) --verify $$f >/dev/null 2>&1 || { echo "  not formatted: $$f"; bad=1; }; \
	done; exit $$bad

test:
	python3 dv/run_tests.py -j $(JOBS)

# elab also checks the registered partition boundaries of each configuration
# (synthesis page, Registered partition boundaries): the pair <cfg>:bnd.
elab:
	@mkdir -p $(BUILD)/elab; printf '%s\n' $(PAIRS) $(foreach c,$(CONFIGS),$(c):bnd) | \
	  xargs -P $(ELAB_JOBS) -n 1 $(call run_pair,yosys elab,\
	  if [ $$top = bnd ]; then mkdir -p $(BUILD)/elab/bnd-$$cfg && \
	  LSN_CFG=$$cfg LSN_BND_DIR=$(BUILD)/elab/bnd-$$cfg \
	  yosys -q -l $(BUILD)/elab/$$cfg-bnd.log -c syn/bnd_check.tcl; \
	  else LSN_CFG=$$cfg LSN_TOP=$$top yosys -q -l $(BUILD)/elab/$$cfg-$$top.log -c syn/elab.tcl; fi)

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
FLOW_HOME          ?= /opt/orfs/flow
SYNTH_CORES        ?= 4
SYNTH_HIERARCHICAL ?= 1
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  NUM_CORES=$(SYNTH_CORES) SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL)

synth: synth-fc

synth-fc synth-dm: synth-%:
	@mkdir -p $(BUILD)/synth/$*
	cd $(BUILD)/synth/$* && $(ORFS) LSN_CFG=$* synth
	cd $(BUILD)/synth/$* && $(ORFS) LSN_CFG=$* run RUN_SCRIPT=$(CURDIR)/syn/sta_synth.tcl \
	  RUN_LOG_NAME_STEM=1_3_synth_sta
	@head -4 $(BUILD)/synth/$*/reports/asap7/lsn_npu_$*/base/synth_sta.rpt
	@head -5 $(BUILD)/synth/$*/reports/asap7/lsn_npu_$*/base/synth_sta_norst.rpt

# One core-domain unit alone through the same flow settings, timed with syn/lsn_unit.sdc:
#   make synth-unit UNIT=lsn_idp [UNIT_CFG=dm]    work in build/synth-unit/<unit>-<cfg>/
UNIT     ?=
UNIT_CFG ?= dm

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: name the module, UNIT=<module>"; exit 1; }
	@mkdir -p $(BUILD)/synth-unit/$(UNIT)-$(UNIT_CFG)
	cd $(BUILD)/synth-unit/$(UNIT)-$(UNIT_CFG) && $(ORFS) LSN_CFG=$(UNIT_CFG) LSN_TOP=$(UNIT) synth
	cd $(BUILD)/synth-unit/$(UNIT)-$(UNIT_CFG) && $(ORFS) LSN_CFG=$(UNIT_CFG) LSN_TOP=$(UNIT) \
	  run RUN_SCRIPT=$(CURDIR)/syn/sta_synth.tcl RUN_LOG_NAME_STEM=1_3_synth_sta
	@head -4 $(BUILD)/synth-unit/$(UNIT)-$(UNIT_CFG)/reports/asap7/$(UNIT)_$(UNIT_CFG)/base/synth_sta.rpt

# Layout of one partition in the stock flow (synthesis page, Layout), settings syn/pnr.mk,
# constraints syn/lsn_part.sdc: synthesis, floorplan with the macros placed, placement,
# clock tree, global and detailed route, the flow's final report, then syn/pnr_sta.tcl
# (setup and hold at both corners, unrouted nets) and one line of figures from
# syn/pnr_report.py, which fails the target on a missing report or a missed figure.
#   make pnr [PART=lsn_part_macgrp] [PNR_CFG=dm] [PNR_CORES=3]   work in build/pnr/<part>-<cfg>/
PART      ?= lsn_part_macgrp
PNR_CFG   ?= dm
PNR_CORES ?= 3
PNR_WORK   = $(CURDIR)/$(BUILD)/pnr/$(PART)-$(PNR_CFG)
PNR_ORFS   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk NUM_CORES=$(PNR_CORES) LSN_CFG=$(PNR_CFG) \
  LSN_PART=$(PART) LSN_PNR_WORK=$(PNR_WORK)

.PHONY: pnr

pnr:
	@mkdir -p $(PNR_WORK)
	cd $(PNR_WORK) && $(PNR_ORFS) finish
	cd $(PNR_WORK) && $(PNR_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=7_pnr_sta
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
	bad=0; for f in $(FORMAL_SBY); do \
	  b=$$(basename $$f .sby); out=$(CURDIR)/$(BUILD)/formal/$$b; rm -rf $$out; mkdir -p $$out; \
	  echo "sby $$f"; \
	  ( cd $$(dirname $$f) && sby -f $$b.sby --prefix $$out/$$b ) > $$out/sby.log 2>&1 || \
	    { echo "  sby failed (rc $$?), see $$out/sby.log"; bad=1; }; \
	  tasks=$$(cd $$(dirname $$f) && sby --dumptasks $$b.sby); \
	  for t in $${tasks:-_}; do \
	    d=$$out/$$b; [ "$$t" = _ ] || d=$$out/$${b}_$$t; \
	    st=$$(cat $$d/status 2>/dev/null | cut -d' ' -f1); \
	    echo "  $$(basename $$d): $${st:-NO STATUS}"; \
	    [ "$$st" = PASS ] || bad=1; \
	  done; \
	done; \
	if [ $$bad -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; echo "formal: all tasks PASS"

# Coverage: dv/run_tests.py --coverage builds and runs every registered test with
# --coverage-line --coverage-user (one coverage file per bench run, in the test's folder),
# then dv/coverage_report.py merges them with verilator_coverage and reports RTL line and
# branch points and the cover points against the targets; exclusions with reasons in
# dv/coverage_waivers.txt, missed figures named in the known-issues list. The target fails
# when either step fails (a test failure not in the known-issues list, a missed figure not
# in it, or a report that cannot run). The doc's test plan, section Coverage, has the figures.
COV_BUILD   ?= $(BUILD)/coverage
COV_TIMEOUT ?= 3600

.PHONY: coverage

coverage:
	@command -v verilator_coverage >/dev/null || \
	  { echo "coverage: verilator_coverage not found"; exit 1; }
	@python3 dv/run_tests.py --coverage -j $(JOBS) --timeout $(COV_TIMEOUT) --build $(COV_BUILD); \
	  rc=$$?; python3 dv/coverage_report.py --build $(COV_BUILD) || exit 1; exit $$rc

# Mutation testing: the one-line RTL faults of dv/mutants/mutants.tsv (drawn once by
# dv/mutants/draw.py), each applied to a copy of the tree in $(MUT_BUILD)/<id>/tree and run
# against its unit's tests, MUT_JOBS mutants at a time (test plan, Mutation testing).
MUT_BUILD ?= $(BUILD)/mutants
MUT_JOBS  ?= 3

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --build $(MUT_BUILD) -j $(MUT_JOBS)

clean:
	rm -rf $(BUILD)
