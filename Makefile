# Lhotse-ISAC build, lint and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

# Shipped builds: name and parameter overrides, the default build first
BUILDS := default cfar0 nomap
BUILD_default :=
SLANG_default :=
BUILD_cfar0 := -GCFAR_EN=0 -GMAP_EXPORT_EN=1
SLANG_cfar0 := -G CFAR_EN=0 -G MAP_EXPORT_EN=1
BUILD_nomap := -GCFAR_EN=1 -GMAP_EXPORT_EN=0
SLANG_nomap := -G CFAR_EN=1 -G MAP_EXPORT_EN=0

# Compiler cache for the C++ that Verilator emits. The mutation copies find
# every file of the suite's build that the fault leaves unchanged. Every model
# file includes a precompiled header built in the same run, which ccache
# caches only with these sloppiness options, and the output is split into a
# fixed number of files, because Verilator would otherwise split it by -j.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

VERILATOR_SIM_FLAGS := --binary --timing --assert -j $(JOBS) --output-groups 8 -Wno-fatal \
  --x-initial unique --x-assign unique -Irtl -Idv/models
VERILATOR_LINT_FLAGS := --lint-only -Wall -Irtl rtl/lint_waivers.vlt

# Each test directory adds its tests here
TESTS :=
include $(sort $(wildcard dv/units/*/test.mk)) $(wildcard dv/top/test.mk) $(wildcard dv/aoa/test.mk) \
  $(wildcard dv/trk/test.mk)

# Coverage instrumentation. Every simulation build counts lines, branches and
# cover points, and every run leaves its data beside its log, so one pass of
# the suite gives both the test and the coverage results for about 10 to 15%
# more simulation time. COVERAGE=0 turns it off, in a BUILD folder of its own
# because a binary is not rebuilt when only the flags change.
COVERAGE ?= 1
COV_DIR := $(BUILD)/coverage
tb_isac_SRC += dv/cover/lh_isac_cover.sv
ifeq ($(COVERAGE),1)
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user
endif

.PHONY: all ci lint elab test test-times coverage coverage-report formal mutants synth synth-block clean pnr pnr-run $(addprefix run-,$(TESTS))

all: lint elab test

# What CI runs. The proofs run beside the suite, and the mutation runs come
# last. The coverage report reads the suite's own data, so the suite runs once.
# Each step leaves its wall and CPU time (seconds) in $(BUILD)/<step>.time.
ci:
	@mkdir -p $(BUILD)
	@TIMEFORMAT="%R %U %S"; exec 3>&2; \
	  { time $(MAKE) --no-print-directory lint elab 2>&3; } 2> $(BUILD)/lint.time || exit 1; \
	  { time $(MAKE) --no-print-directory formal > $(BUILD)/formal.log 2>&1; } 2> $(BUILD)/formal.time & formal_pid=$$!; \
	  { time $(MAKE) --no-print-directory test 2>&3; } 2> $(BUILD)/test.time; test_rc=$$?; \
	  { time $(MAKE) --no-print-directory coverage-report 2>&3; } 2> $(BUILD)/coverage.time; coverage_rc=$$?; \
	  { time $(MAKE) --no-print-directory mutants 2>&3; } 2> $(BUILD)/mutants.time; mutants_rc=$$?; \
	  wait $$formal_pid; formal_rc=$$?; cat $(BUILD)/formal.log; \
	  for step in lint test formal coverage mutants; do tail -1 $(BUILD)/$$step.time | awk -v step=$$step \
	    '{printf "ci: %-8s %6.1f min wall %6.1f min CPU\n", step, $$1 / 60, ($$2 + $$3) / 60}'; done; \
	  echo "ci: test $$test_rc, coverage $$coverage_rc, mutants $$mutants_rc, formal $$formal_rc"; \
	  [ $$test_rc = 0 ] && [ $$coverage_rc = 0 ] && [ $$mutants_rc = 0 ] && [ $$formal_rc = 0 ]

lint: $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(BUILDS)))

$(BUILD)/lint/%.ok: rtl/*.sv rtl/*.f rtl/lint_waivers.vlt
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f rtl/lh_isac.f --top-module lh_isac $(BUILD_$*)
	$(SLANG) -q -f rtl/lh_isac.f --top lh_isac $(SLANG_$*)
	@touch $@

# Elaboration: no latch outside the clock gate, no combinational loop, no
# undriven or multiply driven net
elab: $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(BUILDS)))

$(BUILD)/elab/%.ok: rtl/*.sv rtl/*.f
	@mkdir -p $(dir $@)
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -DSYNTHESIS -f rtl/lh_isac.f --top lh_isac $(SLANG_$*); \
	  proc; select -assert-none t:\$$*latch* a:src=*lh_clock_gate.sv* %d; check -assert; \
	  write_rtlil $(BUILD)/elab/$*.il"
	awk -f syn/undriven.awk $(BUILD)/elab/$*.il
	@touch $@

# The angle-of-arrival estimator, a block of its own with the same checks
lint: $(BUILD)/lint/aoa.ok
elab: $(BUILD)/elab/aoa.ok

$(BUILD)/lint/aoa.ok: rtl/*.sv rtl/*.f rtl/lint_waivers.vlt
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f rtl/lh_aoa.f --top-module lh_aoa
	$(SLANG) -q -f rtl/lh_aoa.f --top lh_aoa
	@touch $@

$(BUILD)/elab/aoa.ok: rtl/*.sv rtl/*.f
	@mkdir -p $(dir $@)
	$(YOSYS) -q -l $(BUILD)/elab/aoa.log -p "read_slang -DSYNTHESIS -f rtl/lh_aoa.f --top lh_aoa; \
	  proc; select -assert-none t:\$$*latch* a:src=*lh_clock_gate.sv* %d; check -assert; \
	  write_rtlil $(BUILD)/elab/aoa.il"
	awk -f syn/undriven.awk $(BUILD)/elab/aoa.il
	@touch $@

# The Kalman tracker, a block of its own with the same checks
lint: $(BUILD)/lint/trk.ok
elab: $(BUILD)/elab/trk.ok

$(BUILD)/lint/trk.ok: rtl/*.sv rtl/*.f rtl/lint_waivers.vlt
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f rtl/lh_trk.f --top-module lh_trk
	$(SLANG) -q -f rtl/lh_trk.f --top lh_trk
	@touch $@

$(BUILD)/elab/trk.ok: rtl/*.sv rtl/*.f
	@mkdir -p $(dir $@)
	$(YOSYS) -q -l $(BUILD)/elab/trk.log -p "read_slang -DSYNTHESIS -f rtl/lh_trk.f --top lh_trk; \
	  proc; select -assert-none t:\$$*latch* a:src=*lh_clock_gate.sv* %d; check -assert; \
	  write_rtlil $(BUILD)/elab/trk.il"
	awk -f syn/undriven.awk $(BUILD)/elab/trk.il
	@touch $@

# Simulation: one binary per testbench build, one run per test. A test.mk sets
# <top>_SRC for each build (and optionally <top>_MODULE, the top module when it
# differs from the build name, and <top>_FLAGS, extra Verilator options such
# as parameter overrides, and <top>_OPT_FAST, the C++ optimization of the
# model in place of Verilator's -Os) and <test>_TOP, <test>_ARGS (and optionally
# <test>_SEED, <test>_TIMEOUT, and <test>_POST, a command run from the
# repository root after a clean simulation that must also exit 0).
SIM_DEPS := $(wildcard rtl/*.sv rtl/*.f dv/*/*.sv dv/*/*.svh dv/*/*/*.sv dv/*/*/*.svh)
TOPS := $(sort $(foreach t,$(TESTS),$($(t)_TOP)))

define BUILD_template
$(BUILD)/sim/$(1)/V$(1): $$(SIM_DEPS)
	@mkdir -p $$(dir $$@)
	@echo "build $(1)"
	@TIMEFORMAT="%R %U %S"; { time $$(VERILATOR) $$(VERILATOR_SIM_FLAGS) $$($(1)_FLAGS) $$($(1)_SRC) \
	  $$(if $$($(1)_OPT_FAST),-MAKEFLAGS OPT_FAST=$$($(1)_OPT_FAST)) \
	  --top-module $$(or $$($(1)_MODULE),$(1)) -Mdir $$(dir $$@) -o V$(1) > $$(dir $$@)build.log 2>&1; } \
	  2> $$(dir $$@)build.time || (tail -40 $$(dir $$@)build.log; exit 1)
endef
$(foreach top,$(TOPS),$(eval $(call BUILD_template,$(top))))

define RUN_template
run-$(1): $(BUILD)/sim/$$($(1)_TOP)/V$$($(1)_TOP)
	@mkdir -p $(BUILD)/results
	@TIMEFORMAT="%R %U %S"; { time timeout $$(or $$($(1)_TIMEOUT),900) $(BUILD)/sim/$$($(1)_TOP)/V$$($(1)_TOP) \
	  +verilator+rand+reset+2 +verilator+seed+$$(or $$($(1)_SEED),$(SEED)) +outdir=$(BUILD)/results $$($(1)_ARGS) \
	  $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(BUILD)/results/$(1).dat) \
	  > $(BUILD)/results/$(1).log 2>&1; } 2> $(BUILD)/results/$(1).time; echo $$$$? > $(BUILD)/results/$(1).rc
	@if [ -n "$$($(1)_POST)" ] && [ "$$$$(cat $(BUILD)/results/$(1).rc)" = 0 ]; then \
	  $$($(1)_POST) >> $(BUILD)/results/$(1).log 2>&1; echo $$$$? > $(BUILD)/results/$(1).rc; fi
	@if [ "$$$$(cat $(BUILD)/results/$(1).rc)" = 0 ] && grep -q '^TEST PASSED' $(BUILD)/results/$(1).log \
	    && ! grep -q -E '%Error|%Fatal|Assertion failed' $(BUILD)/results/$(1).log; then \
	  echo "PASS $(1)"; echo pass > $(BUILD)/results/$(1).status; \
	else \
	  echo "FAIL $(1) (log $(BUILD)/results/$(1).log)"; tail -20 $(BUILD)/results/$(1).log; \
	  echo fail > $(BUILD)/results/$(1).status; \
	fi
endef
$(foreach t,$(TESTS),$(eval $(call RUN_template,$(t))))

# Chain tests of several blocks, outside CI and outside TESTS
include $(wildcard dv/chain/chain.mk)

# Runs start in this order: the long tests that dv/top/test.mk names, then
# the other top-level tests, then the unit tests, so that the builds and runs
# on the longest path begin first.
RUN_ORDER = $(filter $(LONG_TESTS),$(TESTS)) $(filter-out $(LONG_TESTS),$(filter top_%,$(TESTS))) \
  $(filter-out top_%,$(TESTS))

test:
	@rm -rf $(BUILD)/results
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix run-,$(RUN_ORDER)) || true
	@pass=0; fail=0; known=0; for t in $(TESTS); do \
	  st=$$(cat $(BUILD)/results/$$t.status 2>/dev/null); \
	  if [ "$$st" = pass ]; then pass=$$((pass+1)); \
	  elif [ -n "$$(grep -s "^$$t " dv/known_fails.txt)" ]; then known=$$((known+1)); echo "known failure: $$t"; \
	  else fail=$$((fail+1)); echo "failed: $$t"; fi; done; \
	echo "$$known known failures listed in doc/known_issues.rst"; \
	echo "$$pass passed, $$fail failed"; $(MAKE) --no-print-directory test-times; [ $$fail = 0 ]

# CPU time (user and system) of the builds and runs of the last make test,
# the largest first. A build that was up to date shows its last figure.
test-times:
	@for file in $(BUILD)/sim/*/build.time $(BUILD)/results/*.time; do [ -f $$file ] && \
	  tail -1 $$file | awk -v name=$$(basename $$(dirname $$file))/$$(basename $$file .time) \
	    'NF == 3 {print $$2 + $$3, $$1, name}'; done > $(BUILD)/times.txt; true
	@sort -g -r $(BUILD)/times.txt | head -20 | awk '{printf "  %8.1f s CPU %8.1f s wall  %s\n", $$1, $$2, $$3}'
	@awk '{if ($$3 ~ /\/build$$/) builds += $$1; else runs += $$1} \
	  END {printf "CPU time of the suite: builds %.1f min, runs %.1f min\n", builds / 60, runs / 60}' $(BUILD)/times.txt

# Coverage of rtl/ over the whole suite, judged per block (lh_isac, lh_aoa):
# lines and branches against the target, less the entries of
# dv/coverage_exclusions.txt, and every cover point of the block's test plan.
# The shared wrappers count on a line of their own with the same target. The
# report reads the merged data, its lcov export and the annotated sources.
COV_TARGET := 90
VERILATOR_COVERAGE ?= verilator_coverage

# The suite runs first, and the report is printed even when a test failed,
# but then the target fails as well.
coverage:
	@$(MAKE) --no-print-directory test; echo $$? > $(BUILD)/suite.rc
	@$(MAKE) --no-print-directory coverage-report
	@[ "$$(cat $(BUILD)/suite.rc)" = 0 ] || { echo "coverage: the test suite failed"; exit 1; }

coverage-report:
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@data="$$(ls $(BUILD)/results/*.dat 2>/dev/null | \
	    grep -v -F -f <(awk '!/^#/ && NF {print "/" $$1 ".dat"}' dv/known_fails.txt))"; \
	  [ -n "$$data" ] || { echo "coverage: no coverage data in $(BUILD)/results"; exit 1; }; \
	  $(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$data > $(COV_DIR)/merge.log 2>&1 && \
	  $(VERILATOR_COVERAGE) --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat >> $(COV_DIR)/merge.log 2>&1 && \
	  $(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-all $(COV_DIR)/merged.dat \
	    >> $(COV_DIR)/merge.log 2>&1 || { cat $(COV_DIR)/merge.log; echo "coverage: verilator_coverage failed"; exit 1; }
	@set -o pipefail; $(PYTHON) dv/scripts/coverage_report.py --info $(COV_DIR)/merged.info \
	  --data $(COV_DIR)/merged.dat --annotated $(COV_DIR)/annotated --exclusions dv/coverage_exclusions.txt \
	  --target $(COV_TARGET) --units $(wildcard rtl/*.f) --blocks rtl/lh_isac.f rtl/lh_aoa.f rtl/lh_trk.f \
	  --known-fails dv/known_fails.txt \
	  --tests $(addprefix $(BUILD)/results/,$(addsuffix .dat,$(TESTS))) | tee $(COV_DIR)/report.txt

# Synthesis on ASAP7 with the OpenROAD flow scripts, from a copy of rtl/ and
# syn/ in $(BUILD)/synth, then setup timing of the netlist at the slow corner.
# synth-block runs one block, SYNTH_TOP, and fails if the flow cannot run or
# if any setup slack is negative. The estimator runs in $(BUILD)/synth-lh_aoa
# and the tracker in $(BUILD)/synth-lh_trk.
# synth runs synth-block on every block of SYNTH_TOPS (all three, or SYNTH_TOP
# when it is given), up to SYNTH_JOBS at a time, each into
# $(BUILD)/synth-<top>.log. The logs are printed only at the end so that the
# reports of two blocks never interleave. A block whose run did not end with
# exit status 0 counts as failed.
SYNTH_BLOCKS := lh_isac lh_aoa lh_trk
ifeq ($(origin SYNTH_TOP),undefined)
SYNTH_TOPS ?= $(SYNTH_BLOCKS)
else
SYNTH_TOPS ?= $(SYNTH_TOP)
endif
SYNTH_JOBS ?= 3
SYNTH_TOP ?= lh_isac
SYNTH_DIR := $(BUILD)/synth$(if $(filter-out lh_isac,$(SYNTH_TOP)),-$(SYNTH_TOP))
SYNTH_REPORTS := $(SYNTH_DIR)/reports/asap7/$(SYNTH_TOP)/base
SYNTH_CORES ?= 2
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(SYNTH_DIR))/syn/config.mk NUM_CORES=$(SYNTH_CORES) LH_UNIT=$(SYNTH_TOP)
SYNTH_MACROS := $(shell sed -n 's/^LH_RAM_MACROS *+*= *//p' syn/config.mk 2>/dev/null)
SYNTH_PLATFORM_FILES := $(foreach macro,$(SYNTH_MACROS),lef/$(macro).lef lib/NLDM/$(macro).lib) \
  yoSys/cells_clkgate_R.v

synth:
	@mkdir -p $(BUILD) && rm -f $(foreach top,$(SYNTH_TOPS),$(BUILD)/synth-$(top).log $(BUILD)/synth-$(top).rc)
	@echo $(SYNTH_TOPS) | xargs -r -n 1 -P $(SYNTH_JOBS) bash -c 'echo "synth: $$0, log in $(BUILD)/synth-$$0.log"; \
	  $(MAKE) --no-print-directory synth-block SYNTH_TOP=$$0 > $(BUILD)/synth-$$0.log 2>&1; \
	  echo $$? > $(BUILD)/synth-$$0.rc; echo "synth: $$0 finished"'
	@failed=""; for top in $(SYNTH_TOPS); do echo; echo "synth: $$top"; cat $(BUILD)/synth-$$top.log; \
	  [ "$$(cat $(BUILD)/synth-$$top.rc 2>/dev/null)" = 0 ] || failed="$$failed $$top"; done; echo; \
	  if [ -n "$$failed" ]; then echo "synth: failed on$$failed"; exit 1; fi; echo "synth: passed $(SYNTH_TOPS)"

synth-block:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "synth: FLOW_HOME must point to the flow folder of the OpenROAD flow scripts"; exit 1; fi
	@for file in $(SYNTH_PLATFORM_FILES); do [ -f "$(FLOW_HOME)/platforms/asap7/$$file" ] || \
	  { echo "synth: the asap7 platform has no $$file"; exit 1; }; done
	@rm -rf $(SYNTH_DIR)/rtl $(SYNTH_DIR)/syn $(SYNTH_REPORTS)/timing
	@mkdir -p $(SYNTH_DIR)
	cp -r rtl syn $(SYNTH_DIR)/
	$(SYNTH_FLOW) run-yosys RUN_YOSYS_ARGS="-q -l memcheck.log -c syn/memcheck.tcl"
	@echo "flow synthesis, log in $(SYNTH_DIR)/synth.log"
	@$(SYNTH_FLOW) synth > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -30 $(SYNTH_DIR)/synth.log; echo "synth: the flow failed"; exit 1; }
	@echo "timing, log in $(SYNTH_DIR)/timing.log"
	@$(SYNTH_FLOW) run RUN_SCRIPT=syn/timing.tcl RUN_LOG_NAME_STEM=timing > $(SYNTH_DIR)/timing.log 2>&1 || \
	  { tail -30 $(SYNTH_DIR)/timing.log; echo "synth: timing failed to run"; exit 1; }
	@grep -E "Chip area|cells$$" $(SYNTH_REPORTS)/synth_stat.txt | head -2
	@cat $(SYNTH_REPORTS)/timing/wns.txt $(SYNTH_REPORTS)/timing/slack_by_unit.txt
	@grep -q "^wns max 0" $(SYNTH_REPORTS)/timing/wns.txt || \
	  { echo "synth: negative setup slack, see $(SYNTH_REPORTS)/timing/"; exit 1; }

# Formal proofs: every dv/formal/<name>.sby runs in $(BUILD)/formal/<name>,
# up to JOBS at a time. Each proof prints one line with its status, its mode
# (an unbounded proof, a bounded one with its depth, or a cover run that
# fails unless every cover statement is reached within its depth) and its run
# time, and the target fails unless every proof passes. A proof still running after
# FORMAL_TIMEOUT seconds counts as undecided.
SBY ?= sby
FORMAL_TIMEOUT ?= 600
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))
FORMAL_DEPS := $(wildcard rtl/*.sv dv/formal/*.sv)

formal:
	@rm -rf $(BUILD)/formal
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix $(BUILD)/formal/,$(addsuffix .result,$(FORMAL_PROOFS))) || true
	@failed=0; known=0; for proof in $(FORMAL_PROOFS); do \
	  line=$$(cat $(BUILD)/formal/$$proof.result 2>/dev/null || echo "$$proof ERROR"); echo "$$line"; \
	  case "$$line" in "$$proof PASS "*) ;; \
	    *) if grep -q "^$$proof " dv/known_fails.txt 2>/dev/null; then known=$$((known+1)); \
	       echo "known failure: $$proof"; else failed=$$((failed+1)); fi;; esac; done; \
	echo "$$known known failures listed in doc/known_issues.rst"; \
	echo "$$failed of $(words $(FORMAL_PROOFS)) proofs not passed"; [ $$failed = 0 ]

$(BUILD)/formal/%.result: dv/formal/%.sby $(FORMAL_DEPS)
	@rm -rf $(BUILD)/formal/$*
	@cd dv/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f $*.sby -d $(abspath $(BUILD))/formal/$* > /dev/null 2>&1 || true
	@status=$$(awk '{print $$1}' $(BUILD)/formal/$*/status 2>/dev/null); \
	depth=$$(awk '/^depth/ {print $$2}' dv/formal/$*.sby); \
	mode=$$(awk '/^mode/ {print $$2}' dv/formal/$*.sby); \
	case "$$mode" in bmc) bound="bounded, depth $$depth";; cover) bound="cover, depth $$depth";; *) bound=unbounded;; esac; \
	secs=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(BUILD)/formal/$*/logfile.txt 2>/dev/null); \
	echo "$* $${status:-UNDECIDED} $$bound $${secs:-?} s" > $@

clean:
	rm -rf $(BUILD)

# Mutation runs: every row of dv/mutants.tsv against its test, or the rows
# named in MUTANTS
MUTANTS ?=
mutants:
	BUILD=$(BUILD) JOBS=$(JOBS) MUTANTS="$(MUTANTS)" bash dv/scripts/run_mutants.sh

print-top-%:
	@echo $($*_TOP)

# Layout with the OpenROAD flow scripts. Each entry of LH_UNIT is one run,
# <unit>[.<instance path>][:<parameters>][/<child>+<child>...]. The path
# takes an instance inside the unit as the top, as elaborated there, and the
# children after the slash are cut out of the top, their pins becoming ports
# (syn/split.tcl). For example lh_xform.u_core/lh_fft_rotator+lh_fft_sdf_stage
# is the transform core without its rotators and delay-feedback stages. Each
# run copies rtl/ and syn/ to $(PNR_DIR)/<run>, runs the flow there and then
# syn/pnr_check.py on its reports. Up to PNR_JOBS runs go at once through
# global route, each on PNR_CORES cores, and then detailed route and the final
# report one at a time on PNR_ROUTE_CORES, because the detailed route of a
# run with many macros can take 14 GB. The target fails if the flow or the
# check failed on any run.
# PNR_STOP=synth stops each run after synthesis and prints its cells. The
# default list covers every unit of the three blocks (doc/layout.rst).
PNR_STOP ?= finish
PNR_DIR ?= $(BUILD)/pnr
PNR_JOBS ?= 3
PNR_CORES ?= 2
PNR_ROUTE_CORES ?= 6
# Optional so that the copies of make mutants, which carry no syn/, still read
# this file
-include syn/pnr_units.mk
LH_UNIT ?= $(PNR_UNITS)

pnr:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: FLOW_HOME must point to the flow folder of the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_DIR) && rm -f $(PNR_DIR)/failed && touch $(PNR_DIR)/failed
	@printf '%s\n' $(LH_UNIT) | xargs -P $(PNR_JOBS) -I{} \
	  $(MAKE) --no-print-directory pnr-run PNR_SPEC={} || true
	@if [ -s $(PNR_DIR)/failed ]; then echo "pnr: failed on $$(sort $(PNR_DIR)/failed | tr '\n' ' ')"; exit 1; fi
	@echo "pnr: every run passed"

PNR_SPEC ?=
PNR_NAME = $(shell echo '$(PNR_SPEC)' | sed 's/[^A-Za-z0-9]\{1,\}/_/g; s/_$$//')
pnr-run:
	@spec='$(PNR_SPEC)'; unit=$${spec%%[.:/]*}; rest=$${spec#"$$unit"}; \
	keep=$$(echo "$$rest" | sed -n 's|^\.\([^:/]*\).*|\1|p'); \
	params=$$(echo "$$rest" | sed -n 's|^[^:/]*:\([^/]*\).*|\1|p'); \
	cut=$$(echo "$$rest" | sed -n 's|^[^/]*/||p' | tr '+' ' '); \
	name=$(PNR_NAME); dir=$(PNR_DIR)/$$name; \
	rm -rf $$dir && mkdir -p $$dir && cp -r rtl syn $$dir/ || { echo "$$spec" >> $(PNR_DIR)/failed; exit 1; }; \
	echo "pnr: $$spec started, log in $$dir/flow.log"; \
	flow() { MAKEFLAGS= $(MAKE) --no-print-directory -C $$dir -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_DIR))/$$name/syn/config.mk LH_UNIT=$$unit LH_KEEP="$$keep" \
	  LH_PARAMS="$$params" LH_CUT="$$cut" $(PNR_ARGS_$(PNR_NAME)) "$$@"; }; \
	if [ "$(PNR_STOP)" = finish ]; then \
	  flow NUM_CORES=$(PNR_CORES) grt > $$dir/flow.log 2>&1 && \
	  ( flock 9 && flow NUM_CORES=$(PNR_ROUTE_CORES) finish >> $$dir/flow.log 2>&1 ) 9> $(PNR_DIR)/route.lock; \
	else flow NUM_CORES=$(PNR_CORES) $(PNR_STOP) > $$dir/flow.log 2>&1; fi; \
	if [ $$? = 0 ]; then \
	  if [ "$(PNR_STOP)" = finish ]; then \
	    $(PYTHON) syn/pnr_check.py $$dir $$unit "$$spec" > $$dir/check.log 2>&1 || echo "$$spec" >> $(PNR_DIR)/failed; \
	  else grep -E "cells$$" $$dir/reports/asap7/$$unit/base/synth_stat.txt | head -1 > $$dir/check.log; fi; \
	else \
	  tail -30 $$dir/flow.log > $$dir/check.log; echo "pnr: the flow failed on $$spec" >> $$dir/check.log; \
	  echo "$$spec" >> $(PNR_DIR)/failed; \
	fi; \
	echo "pnr: $$spec finished"; cat $$dir/check.log

# Gate-level simulation of the synthesized netlist, outside CI. GATE_TOP picks
# lh_isac, lh_aoa or lh_trk, and NETLIST defaults to the output of make synth
# for it. gate-reset starts every flop at X in Icarus and checks the control
# outputs through reset and after it, and gate-test runs GATE_TEST on the
# netlist in Verilator. Both print their run time and peak memory.
include dv/gate/gate.mk
GATE_POST = $(subst $(BUILD)/results,$(GATE_DIR)/results,$($(GATE_TEST)_POST))

.PHONY: gate gate-reset gate-test gate-models gate-check

gate: gate-reset gate-test

gate-check:
	@[ -n "$(GATE_TB)" ] || { echo "gate: GATE_TOP must be lh_isac, lh_aoa or lh_trk"; exit 1; }
	@if [ -z "$(FLOW_HOME)" ] || [ ! -d "$(GATE_CELL_DIR)" ]; then \
	  echo "gate: FLOW_HOME must point to the flow folder with the asap7 cell models"; exit 1; fi
	@[ -f "$(NETLIST)" ] || { echo "gate: no netlist at $(NETLIST), run make synth or set NETLIST"; exit 1; }
	@missing=$$(sed -n 's/^ *\(fake\(ram\|regfile\)[0-9a-z_]*\) .*/\1/p' $(NETLIST) | sort -u | \
	  while read -r macro; do [ -f dv/models/$$macro.sv ] || echo $$macro; done); \
	  [ -z "$$missing" ] || { echo "gate: no model in dv/models for" $$missing; exit 1; }
	@mkdir -p $(GATE_DIR)
	@echo "$(abspath $(NETLIST))" | cmp -s - $(GATE_DIR)/netlist.path || echo "$(abspath $(NETLIST))" > $(GATE_DIR)/netlist.path

gate-reset: gate-check
	@echo "gate-reset: compiling $(NETLIST) in Icarus"
	@$(TIME) -v -o $(GATE_DIR)/reset_compile.time $(IVERILOG) -g2012 -o $(GATE_DIR)/reset.vvp -s $(GATE_RESET_TB) \
	  $(GATE_RESET_SRC) > $(GATE_DIR)/reset_compile.log 2>&1 || \
	  { grep -v "sorry: ifnone" $(GATE_DIR)/reset_compile.log | tail -20; echo "gate-reset: compile failed"; exit 1; }
	@$(TIME) -v -o $(GATE_DIR)/reset_run.time $(VVP) -n $(GATE_DIR)/reset.vvp +reset_cycles=$(GATE_RESET_CYCLES) > $(GATE_DIR)/reset.log 2>&1; \
	  echo $$? > $(GATE_DIR)/reset.rc
	@for step in compile run; do awk -v step=$$step '/Elapsed/ {time = $$NF} /Maximum resident/ {mem = $$NF} \
	  END {printf "gate-reset: %s %s, peak %.1f GB\n", step, time, mem / 1048576}' $(GATE_DIR)/reset_$$step.time; done
	@grep -v "^VCD\|sorry" $(GATE_DIR)/reset.log | tail -16
	@if [ "$$(cat $(GATE_DIR)/reset.rc)" = 0 ] && grep -q '^TEST PASSED' $(GATE_DIR)/reset.log \
	    && ! grep -q -E '^ERROR|TEST FAILED' $(GATE_DIR)/reset.log; then echo "PASS gate-reset $(GATE_TOP)"; \
	else echo "FAIL gate-reset $(GATE_TOP) (log $(GATE_DIR)/reset.log)"; exit 1; fi

# The sequential cell models for Verilator against the platform's in Icarus
gate-models: gate-check
	@rm -rf $(GATE_DIR)/models && mkdir -p $(GATE_DIR)/models
	@$(IVERILOG) -g2012 -o $(GATE_DIR)/models/seq.vvp -s tb_seq_models $(GATE_SEQ_CELLS) \
	  dv/gate/tb_seq_models.sv > $(GATE_DIR)/models/build.log 2>&1 && \
	  $(VVP) -n $(GATE_DIR)/models/seq.vvp > $(GATE_DIR)/models/icarus.log 2>&1 && \
	  $(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style dv/gate/asap7_seq_models.sv dv/gate/tb_seq_models.sv \
	  --top-module tb_seq_models -Mdir $(GATE_DIR)/models/obj >> $(GATE_DIR)/models/build.log 2>&1 && \
	  $(GATE_DIR)/models/obj/Vtb_seq_models > $(GATE_DIR)/models/verilator.log 2>&1 || \
	  { tail -20 $(GATE_DIR)/models/build.log; echo "gate-models: the model check did not run"; exit 1; }
	@grep " d " $(GATE_DIR)/models/icarus.log > $(GATE_DIR)/models/icarus.trace; \
	  grep " d " $(GATE_DIR)/models/verilator.log > $(GATE_DIR)/models/verilator.trace; \
	  if [ -s $(GATE_DIR)/models/icarus.trace ] && cmp -s $(GATE_DIR)/models/icarus.trace $(GATE_DIR)/models/verilator.trace; \
	  then echo "PASS gate-models ($$(wc -l < $(GATE_DIR)/models/icarus.trace) cycles)"; \
	  else echo "FAIL gate-models: the traces in $(GATE_DIR)/models differ"; exit 1; fi

# Verilator 5.052 takes hours over hundreds of thousands of instances of one
# module, so it gets the netlist flattened. A celldefine module is read by
# read_slang only as a top, so the cells, our flop model and the RAM models
# are read first as tops of their own, and the clock gate and the RAMs become
# black boxes that stay instances. The netlist is read second, and its units
# (SYNTH_KEEP_UNITS=1) are inlined as it is read. With --keep-hierarchy,
# read_slang makes module names from escaped instance names (\g_cfar.u_cfar)
# that RTLIL refuses.
GATE_MODELS = $(GATE_COMB_CELLS) dv/gate/asap7_seq_models.sv $(GATE_RAMS)

$(GATE_FLAT): $(GATE_DIR)/netlist.path $(NETLIST) dv/gate/asap7_seq_models.sv
	@echo "gate-test: flattening $(NETLIST) in Yosys, log in $(GATE_DIR)/flatten.log"
	@$(TIME) -v -o $(GATE_DIR)/flatten.time $(YOSYS) -q -l $(GATE_DIR)/flatten.log -p "\
	  read_slang --single-unit --ignore-timing --udp-handling blackboxes \
	    $$(sed -n 's/^module \([A-Za-z0-9_]*\).*/--top \1/p' $(GATE_MODELS) | tr '\n' ' ') $(GATE_MODELS); \
	  blackbox ICGx1_ASAP7_75t_R fakeram* fakeregfile*; \
	  read_slang --top $(GATE_TOP) $(NETLIST); \
	  hierarchy -check -top $(GATE_TOP); flatten; delete t:\$$scopeinfo; opt_clean -purge; stat; \
	  rename $(GATE_TOP) $(GATE_TOP)_netlist; write_verilog -noattr $@" > /dev/null 2>&1 || { tail -20 $(GATE_DIR)/flatten.log; echo "gate-test: flattening failed"; exit 1; }

# Verilator is left to finish before the C++ compile, which would otherwise
# start while it still holds its memory.
$(GATE_DIR)/sim/V$(GATE_TB): $(GATE_FLAT) $(SIM_DEPS) dv/gate/gate.mk
	@rm -rf $(dir $@) && mkdir -p $(dir $@)
	@echo "gate-test: building $(GATE_TB) on $(NETLIST) in Verilator, log in $(dir $@)build.log"
	@$(TIME) -v -o $(GATE_DIR)/verilate.time $(VERILATOR) $(GATE_VERILATOR_FLAGS) $(GATE_TB_SRC) \
	  --top-module $(GATE_TB) -Mdir $(dir $@) -o V$(GATE_TB) > $(dir $@)build.log 2>&1 || (tail -40 $(dir $@)build.log; exit 1)
	@$(TIME) -v -o $(GATE_DIR)/compile.time $(MAKE) --no-print-directory -C $(dir $@) -f V$(GATE_TB).mk -j $(JOBS) \
	  $(GATE_OPT) >> $(dir $@)build.log 2>&1 || (tail -40 $(dir $@)build.log; exit 1)

gate-test: gate-models
	@[ -n "$(filter $(GATE_TEST),$(TESTS))" ] && [ "$($(GATE_TEST)_TOP)" = "$(GATE_TB)" ] || \
	  { echo "gate-test: $(GATE_TEST) is not a test of $(GATE_TB)"; exit 1; }
	@$(MAKE) --no-print-directory $(GATE_DIR)/sim/V$(GATE_TB)
	@rm -rf $(GATE_DIR)/results && mkdir -p $(GATE_DIR)/results
	@echo "gate-test: running $(GATE_TEST), log in $(GATE_DIR)/results/$(GATE_TEST).log"
	@$(TIME) -v -o $(GATE_DIR)/run.time timeout $(GATE_TIMEOUT) $(GATE_DIR)/sim/V$(GATE_TB) \
	  +verilator+rand+reset+2 +verilator+seed+$(or $($(GATE_TEST)_SEED),$(SEED)) +outdir=$(GATE_DIR)/results \
	  $($(GATE_TEST)_ARGS) > $(GATE_DIR)/results/$(GATE_TEST).log 2>&1; echo $$? > $(GATE_DIR)/results/$(GATE_TEST).rc
	$(if $(strip $(GATE_POST)),@if [ "$$(cat $(GATE_DIR)/results/$(GATE_TEST).rc)" = 0 ]; then \
	  ( $(GATE_POST) ) >> $(GATE_DIR)/results/$(GATE_TEST).log 2>&1; echo $$? > $(GATE_DIR)/results/$(GATE_TEST).rc; fi)
	@for step in flatten verilate compile run; do [ -f $(GATE_DIR)/$$step.time ] && awk -v step=$$step \
	  '/Elapsed/ {time = $$NF} /Maximum resident/ {mem = $$NF} \
	  END {printf "gate-test: %s %s, peak %.1f GB\n", step, time, mem / 1048576}' $(GATE_DIR)/$$step.time; done; true
	@if [ "$$(cat $(GATE_DIR)/results/$(GATE_TEST).rc)" = 0 ] && grep -q '^TEST PASSED' $(GATE_DIR)/results/$(GATE_TEST).log \
	    && ! grep -q -E '%Error|%Fatal|Assertion failed' $(GATE_DIR)/results/$(GATE_TEST).log; then \
	  echo "PASS gate-test $(GATE_TEST)"; \
	else echo "FAIL gate-test $(GATE_TEST) (log $(GATE_DIR)/results/$(GATE_TEST).log)"; \
	  tail -20 $(GATE_DIR)/results/$(GATE_TEST).log; exit 1; fi
