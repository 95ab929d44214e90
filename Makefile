# ============================================================================
# Makefile : lint, elaboration, tests, mutants, synthesis and layout
# ============================================================================

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILD         := build
JOBS          ?= $(shell nproc)
TEST_LIST     := dv/tests.list
TEST_TIMEOUT  ?= 1500
SIM_CACHE     ?= $(BUILD)/simcache
TEST_SIM      ?= default
# Plusargs added to every run, for example +stop_on_fail
TEST_PLUSARGS ?=
WAIVERS       := rtl/lint_waivers.vlt
MUTANT_TABLE  := dv/mutants/mutants.tsv
MACRO_MODELS  := rtl/models/macros.f
ELAB_MODELS   := $(wildcard rtl/models/*.sv)
ELAB_BLACKBOX ?= $(basename $(notdir $(ELAB_MODELS)))
RECORD        ?= 0

include tools/flow.mk
include dv/unit/access/openocd/openocd.mk

# The shipped builds are sno_top and every other rtl/*.f named after a module,
# which is its top. Lists without such a module are parts of a build.
BUILD_TOPS   := $(shell for list in rtl/*.f; do top=$$(basename $$list .f); \
                  grep -qsE "^\s*module\s+$$top\b" rtl/*.sv && echo $$top; done)
BUILDS       ?= sno_top $(filter-out sno_top,$(BUILD_TOPS))
# Sweep builds are sno_top under the named configurations of rtl/builds/.
SWEEPS       ?= $(basename $(notdir $(wildcard rtl/builds/*.f)))
RTL_INPUTS_SWEEP = $(wildcard rtl/builds/*.f)
RTL_INPUTS   := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/models/*) $(WAIVERS) Makefile tools/flow.mk

.PHONY: ci lint elab test test-rest coverage cov-benches cov-unique model mutants mutant-proofs format-check synth pnr gate versions clean FORCE

# ============================================================================
# Continuous integration
# ============================================================================

# Every check runs even after one fails, so one run reports them all. Each
# test of the list runs once: make coverage runs the tests of the covered
# testbenches under Verilator, and make test-rest runs the others in the
# simulator. make mutants runs last and takes the baseline of each named
# test from those runs. The closing line counts the test verdicts.
MUTANT_ROWS   = $(shell awk -F'\t' 'NR > 1 && !/^#/ && NF' $(MUTANT_TABLE) 2>/dev/null | wc -l)
CI_TARGETS    = lint elab formal access-openocd coverage test-rest $(if $(filter-out 0,$(MUTANT_ROWS)),mutants)

ci: $(BUILD)/tests.mk
	@status=0; tick=$$(getconf CLK_TCK); \
	cpu() { awk -v tick=$$tick '{ printf "%d", ($$16 + $$17) / tick }' /proc/$$$$/stat; }; \
	for target in $(CI_TARGETS); do \
	  echo "==== make $$target"; start=$$(date +%s); used=$$(cpu); \
	  $(MAKE) -k --no-print-directory BASELINE="$(COV_BUILD)/test $(BUILD)/test" $$target || status=1; \
	  echo "==== make $$target: $$(( $$(date +%s) - start )) s, $$(( $$(cpu) - used )) CPU-s"; \
	done; \
	$(call TEST_SUMMARY,ci,$(foreach test,$(TESTS),$(if $(filter $(test),$(COV_TESTS)),$(COV_BUILD),$(BUILD))/test/$(test).result)) \
	  || status=1; \
	exit $$status

versions:
	@$(FLOW_VERSIONS); verilator --version; slang --version; python3 --version

# ============================================================================
# Lint
# ============================================================================

# The macro models are linted with each build, because the RAM wrapper
# instantiates the macros. Elaboration and synthesis keep them as black boxes.

# $(call check,label,command): run into $@.log, print the log on failure
define check
	@mkdir -p $(@D)
	@if $(2) > $@.log 2>&1; then touch $@; echo "$(1): clean"; \
	else cat $@.log; echo "$(1): FAILED ($@.log)"; exit 1; fi
endef

lint: $(addprefix $(BUILD)/lint/,$(addsuffix .verilator,$(BUILDS) $(SWEEPS)) \
        $(addsuffix .slang,$(BUILDS) $(SWEEPS)))
	@echo "lint: $(words $(BUILDS) $(SWEEPS)) builds clean"

rtl/%.f:
	@echo "build list $@ is missing"; exit 1

$(BUILD)/lint/%.verilator: rtl/%.f $(RTL_INPUTS)
	$(call check,lint $* Verilator,verilator --lint-only -Wall --top-module $* -f $< -f $(MACRO_MODELS) $(WAIVERS))

$(BUILD)/lint/%.slang: rtl/%.f $(RTL_INPUTS)
	$(call check,lint $* slang,slang -q -Werror --error-limit 0 --top $* -f $< -f $(MACRO_MODELS))

$(BUILD)/lint/sno_top_%.verilator: rtl/builds/sno_top_%.f $(RTL_INPUTS) $(RTL_INPUTS_SWEEP)
	$(call check,lint sno_top_$* Verilator,verilator --lint-only -Wall --top-module sno_top -f $< -f $(MACRO_MODELS) $(WAIVERS))

$(BUILD)/lint/sno_top_%.slang: rtl/builds/sno_top_%.f $(RTL_INPUTS) $(RTL_INPUTS_SWEEP)
	$(call check,lint sno_top_$* slang,slang -q -Werror --error-limit 0 --top sno_top -f $< -f $(MACRO_MODELS))

# The MISR feedback polynomials of rtl/sno_misr.sv must be primitive and equal
# to the table of the specification.
lint: $(BUILD)/lint/misr_poly.ok

$(BUILD)/lint/misr_poly.ok: rtl/sno_misr.sv doc/interface.rst dv/unit/cmp/misr_poly.py
	$(call check,lint MISR polynomials,python3 dv/unit/cmp/misr_poly.py)

# The ROM signature constants of rtl/sno_rom_pkg.sv must be what
# rtl/builds/rom_sig.py makes of the manifests rtl/builds/*.roms and the images
# they name, so a hand edit of an image or of the generated file fails.
ROM_MANIFESTS := $(wildcard rtl/builds/*.roms)
ROM_IMAGES    := $(if $(ROM_MANIFESTS),$(wildcard $(shell awk '$$1 == "rom" { print $$3 }' $(ROM_MANIFESTS))))

lint: $(BUILD)/lint/rom_sig.ok

$(BUILD)/lint/rom_sig.ok: $(ROM_MANIFESTS) rtl/sno_rom_pkg.sv rtl/builds/rom_sig.py rtl/sno_misr.sv \
                          rtl/sno_pkg.sv $(ROM_IMAGES)
	$(call check,lint ROM signatures,python3 rtl/builds/rom_sig.py check $(ROM_MANIFESTS))

# Each dv/tests/cases/cfg_<rule>_<name>.sv breaks one rule of cfg_check and
# must be stopped by the message of that rule. Rule 00 is a legal
# configuration and must elaborate. Only slang runs them, because Verilator
# stops at the first error and some broken fields fail a cast before the
# check is reached. A case that places a CAM collar is read with
# SNO_CAM_PORTS, which sno_top requires of every build with CAM collars.
CFG_CASES    := $(basename $(notdir $(wildcard dv/tests/cases/cfg_*.sv)))

lint: $(CFG_CASES:%=$(BUILD)/lint/%.cfg)

$(BUILD)/lint/cfg_%.cfg: dv/tests/cases/cfg_%.sv $(RTL_INPUTS)
	@mkdir -p $(@D)
	@rule=$$(( 10#$(firstword $(subst _, ,$*)) )); rc=0; \
	cam=$$(grep -qE 'cam_entry|PORT_CAM' $< && echo -DSNO_CAM_PORTS || true); \
	slang -q --error-limit 0 $$cam --top cfg_$* -f rtl/sno_top.f -f $(MACRO_MODELS) $< > $@.log 2>&1 || rc=$$?; \
	seen=$$(sed -nE 's/.*error: .*configuration rejected, rule ([0-9]+)$$/\1/p' $@.log | sort -u | xargs); \
	if { [ $$rule -eq 0 ] && [ $$rc -eq 0 ] && [ -z "$$seen" ]; } || \
	   { [ $$rule -ne 0 ] && [ $$rc -ne 0 ] && [ "$$seen" = "$$rule" ]; }; then \
	  touch $@; echo "lint cfg_$*: $${seen:+rejected by rule }$${seen:-accepted}"; \
	else \
	  cat $@.log; echo "lint cfg_$*: FAILED, exit $$rc, rule $${seen:-none}, expected $$rule ($@.log)"; exit 1; \
	fi

# ============================================================================
# Elaboration for synthesis
# ============================================================================

elab: $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(BUILDS) $(SWEEPS)))
	@echo "elab: $(words $(BUILDS) $(SWEEPS)) builds clean"

$(BUILD)/elab/sno_top_%.ok: rtl/builds/sno_top_%.f $(RTL_INPUTS) $(RTL_INPUTS_SWEEP)
	@mkdir -p $(@D)
	@rc=0; $(call ELAB_RUN,$<,sno_top) > $@.log 2>&1 || rc=$$?; \
	if [ $$rc -ne 0 ] || grep -Eq '$(ELAB_FINDING)' $@.log; then \
	  grep -E '$(ELAB_FINDING)' $@.log || cat $@.log; \
	  echo "elab sno_top_$*: FAILED, exit $$rc ($@.log)"; exit 1; \
	fi; \
	touch $@; echo "elab sno_top_$*: clean"

$(BUILD)/elab/%.ok: rtl/%.f $(RTL_INPUTS)
	@mkdir -p $(@D)
	@rc=0; $(call ELAB_RUN,$<,$*) > $@.log 2>&1 || rc=$$?; \
	if [ $$rc -ne 0 ] || grep -Eq '$(ELAB_FINDING)' $@.log; then \
	  grep -E '$(ELAB_FINDING)' $@.log || cat $@.log; \
	  echo "elab $*: FAILED, exit $$rc ($@.log)"; exit 1; \
	fi; \
	touch $@; echo "elab $*: clean"

# ============================================================================
# Tests
# ============================================================================

# The list is turned into make variables: <name>.list, .top, .seed, .init and
# .args for each test, TESTS in list order, XFAIL and NOCOV.
define TESTS_AWK
/^[ \t]*(#|$$)/ { next }
NF < 5 {
  printf "%s:%d: needs name, file list, top, seed and init\n", FILENAME, FNR > "/dev/stderr"
  bad = 1; next
}
($$1 in seen) || $$4 !~ /^[0-9]+$$/ || system("test -f " $$2) != 0 {
  printf "%s:%d: duplicate name, bad seed or missing file list\n", FILENAME, FNR > "/dev/stderr"
  bad = 1; next
}
{
  seen[$$1] = 1
  args = ""
  print "TESTS += " $$1
  print $$1 ".list := " $$2
  print $$1 ".top := " $$3
  print $$1 ".seed := " $$4
  print $$1 ".init := " ($$5 == "x" ? "" : $$5)
  for (i = 6; i <= NF; i++)
    if ($$i == "xfail") print "XFAIL += " $$1
    else if ($$i == "nocov") print "NOCOV += " $$1
    else args = args " " $$i
  print $$1 ".args :=" args
}
END { exit bad }
endef
export TESTS_AWK

$(BUILD)/tests.mk: $(TEST_LIST)
	@mkdir -p $(@D)
	@awk "$$TESTS_AWK" $< > $@.tmp || { rm -f $@ $@.tmp; exit 1; }
	@mv $@.tmp $@

-include $(BUILD)/tests.mk

ifeq ($(TEST_SIM),verilator)
VERILATOR_TEST_FLAGS ?=
VERILATOR_TEST_SOURCES ?=

# The Verilator runtime is compiled alike in every testbench, so with ccache
# installed its objects are compiled once and then taken from a cache in the
# build folder. The model code does not go through the cache, because it
# differs between testbenches and reads a precompiled header.
VERILATOR_CCACHE      := $(shell command -v ccache)
VERILATOR_CACHE_ENV    = $(if $(VERILATOR_CCACHE),env CCACHE_DIR=$(abspath $(BUILD)/ccache))
VERILATOR_CACHE_FLAGS  = $(if $(VERILATOR_CCACHE),-MAKEFLAGS --file=$(abspath dv/cov/runtime.mk))

# Tests of one testbench share its build. The lock holds the later ones back
# until the first has built, and they then find every file up to date.
VTEST_DIR     = $(BUILD)/vtest/$(basename $(notdir $($(1).list)))_$($(1).top)
TEST_BUILD    = mkdir -p $(call VTEST_DIR,$(1)) && flock $(call VTEST_DIR,$(1))/.lock \
                $(VERILATOR_CACHE_ENV) verilator --binary --timing --assert -Wno-fatal $(VERILATOR_TEST_FLAGS) \
                $(call COV_OPT,$(call VTEST_DIR,$(1))) $(VERILATOR_CACHE_FLAGS) --top-module $($(1).top) \
                -f $($(1).list) $(VERILATOR_TEST_SOURCES) -Mdir $(call VTEST_DIR,$(1)) -o sim
TEST_RUN      = $(call VTEST_DIR,$(1))/sim +verilator+seed+$($(1).seed) \
                $(if $($(1).init),+verilator+rand+reset+2) \
                +verilator+coverage+file+$(BUILD)/vtest/$(1).dat $($(1).args) $(TEST_PLUSARGS)
else
TEST_BUILD    = $(call SIM_BUILD,$($(1).list),$($(1).top))
TEST_RUN      = $(call SIM_RUN,$($(1).list),$($(1).top),$($(1).seed),$($(1).init),$($(1).args) $(TEST_PLUSARGS))
endif

# A test passes when it builds, exits 0 within TEST_TIMEOUT and its log has a
# line starting with PASS and none starting with FAIL. The result file holds
# the verdict, the seconds taken and the CPU seconds of the build and run.
$(BUILD)/test/%.result: FORCE | $(BUILD)/tests.mk
	@mkdir -p $(@D) $(SIM_CACHE)
	@log=$(@D)/$*.log; start=$$(date +%s); verdict=pass; rc=0; : > $$log; \
	cpu() { awk -v tick=$$(getconf CLK_TCK) '{ printf "%d", ($$16 + $$17) / tick }' /proc/$$$$/stat; }; \
	if [ -z "$($*.top)" ]; then verdict="not in $(TEST_LIST)"; \
	elif [ -n "$($*.init)" ] && ! grep -rqE '^\s*module\s+$($*.init)\b' rtl dv; then \
	  verdict="random-init module $($*.init) not found"; \
	elif ! ( $(call TEST_BUILD,$*) ) >> $$log 2>&1; then verdict="build error"; \
	else \
	  timeout -k 10 $(TEST_TIMEOUT) $(call TEST_RUN,$*) >> $$log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then verdict="timeout"; \
	  elif [ $$rc -ne 0 ]; then verdict="exit $$rc"; \
	  elif grep -q '^FAIL' $$log; then verdict="FAIL line"; \
	  elif ! grep -q '^PASS' $$log; then verdict="no PASS line"; fi; \
	fi; \
	echo "$$verdict|$$(( $$(date +%s) - start ))|$$(cpu)" > $@

# $(call TEST_SUMMARY,label,result files): a line per test and the count.
# A missing result file is a failure.
define TEST_SUMMARY
passed=0; failed=0; known=0; \
for file in $(2); do \
  name=$$(basename $$file .result); verdict="no result"; seconds=-; cpu=-; \
  [ -f $$file ] && IFS='|' read -r verdict seconds cpu < $$file; \
  case " $(XFAIL) " in *" $$name "*) xfail=1 ;; *) xfail=0 ;; esac; \
  if [ "$$verdict" = pass ]; then \
    passed=$$((passed + 1)); \
    if [ $$xfail = 1 ]; then note="  listed as xfail, drop the mark"; else note=""; fi; \
    printf '  PASS   %-36s %5s s %5s CPU-s%s\n' $$name $$seconds "$${cpu:--}" "$$note"; \
  elif [ $$xfail = 1 ]; then \
    known=$$((known + 1)); \
    printf '  XFAIL  %-36s %5s s %5s CPU-s  %s\n' $$name $$seconds "$${cpu:--}" "$$verdict"; \
  else \
    failed=$$((failed + 1)); \
    printf '  FAIL   %-36s %5s s %5s CPU-s  %s, see %s\n' $$name $$seconds "$${cpu:--}" "$$verdict" $${file%.result}.log; \
  fi; \
done; \
if [ $$known -ne 0 ]; then echo "$(1): $$known known failures (xfail) not counted below"; fi; \
echo "$(1): $$passed passed, $$failed failed"; \
[ $$failed -eq 0 ] && [ $$passed -ne 0 ]
endef

# Every test of the list in the simulator
test: $(BUILD)/tests.mk $(TESTS:%=$(BUILD)/test/%.result)
	@[ -n "$(strip $(TESTS))" ] || { echo "test: $(TEST_LIST) lists no test"; exit 1; }
	@$(call TEST_SUMMARY,test,$(TESTS:%=$(BUILD)/test/%.result))

# The tests that make coverage leaves out, in the simulator
test-rest: $(BUILD)/tests.mk $(NOCOV:%=$(BUILD)/test/%.result)
	@[ -n "$(strip $(NOCOV))" ] || { echo "test-rest: no test outside make coverage"; exit 0; }
	@$(call TEST_SUMMARY,test-rest,$(NOCOV:%=$(BUILD)/test/%.result))

# ============================================================================
# Coverage
# ============================================================================

# Every test of the list that is not marked nocov runs under Verilator with
# the cover point modules bound in. Tests of one testbench and file list share
# one build, and the builds and runs share the JOBS slots. Each test's data
# holds every point of its build, also those at count zero, so code and cover
# points that no test reaches count as missed. Only tests that pass are
# merged, and a test that is neither merged nor xfail fails the run. Below a
# target the run passes only within dv/cov/shortfall.txt, which records the
# known miss: no figure may fall under its floor, and every missed bin must
# be listed there with its reason.
COV_BUILD     ?= $(BUILD)/coverage
COV_SOURCES   := -f dv/cov/cov.f dv/cov/cov.vlt
COV_LENGTHS   := dv/cov/lengths.txt
COV_SHORTFALL := dv/cov/shortfall.txt
COV_TESTS      = $(filter-out $(NOCOV),$(TESTS))

# Line and branch counters are kept out of the testbenches (dv/cov/cov.vlt).
# The generated C++ is cut into files of about 20,000 lines and compiled in
# JOBS groups, so that the compile of one testbench uses every core.
COV_SPLIT     := --output-split 20000 --output-split-cfuncs 2000 -j $(JOBS)
COV_FLAGS     := --coverage-line --coverage-user $(COV_SPLIT)

# The constructors are compiled at -O0 and the Verilator runtime at -O1. The
# model code is compiled at -O1 only in the testbenches named here by their
# build folder, whose tests run long enough to repay it. Elsewhere -O0 costs
# less CPU time for build and tests together. Testbench tasks with delays
# are the costly part at -O1: the access and signature comparator builds took
# about 310 CPU seconds each at -O1 without the cache and 100 and 70 at -O0
# with it, while their tests took 12 s more in all.
COV_FAST_BENCHES ?= tb_top_tb_top seq_tb_seq fuse_tb_fuse bira_tb_bira net_tb_net
COV_OPT        = $(addprefix -MAKEFLAGS , \
                   OPT_FAST=$(if $(filter $(notdir $(1)),$(COV_FAST_BENCHES)),-O1,-O0) OPT_SLOW=-O0 OPT_GLOBAL=-O1)

# The Verilator wrapper also reads VERILATOR_TEST_FLAGS from the environment,
# where make places command-line variables, so they are kept out of it.
unexport VERILATOR_TEST_FLAGS VERILATOR_TEST_SOURCES TESTS

coverage: $(BUILD)/tests.mk
	@rm -f $(COV_BUILD)/vtest/*.dat $(COV_BUILD)/test/*.result
	@status=0; start=$$(date +%s); \
	echo "coverage: $(words $(COV_TESTS)) of $(words $(TESTS)) tests, $(JOBS) jobs, load $$(cut -d' ' -f1-3 /proc/loadavg)"; \
	$(if $(NOCOV),echo "coverage: left out (nocov in $(TEST_LIST)): $(NOCOV)";) \
	$(MAKE) -k -j$(JOBS) --no-print-directory BUILD=$(COV_BUILD) COV_BUILD=$(COV_BUILD) TEST_SIM=verilator \
	  VERILATOR_TEST_FLAGS="$(COV_FLAGS)" VERILATOR_TEST_SOURCES="$(COV_SOURCES)" TESTS="$(COV_TESTS)" \
	  cov-benches test || status=1; \
	python3 dv/cov/report.py --build $(COV_BUILD) --exclusions dv/cov/exclusions.txt \
	  $(addprefix --shortfall ,$(wildcard $(COV_SHORTFALL))) --xfail "$(XFAIL)" $(COV_TESTS) || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s, load $$(cut -d' ' -f1-3 /proc/loadavg)"; \
	exit $$status

# Points that only the tests named in UNIQUE reach, from the data of the last
# make coverage, each test alone or with UNIQUE_GROUP=1 all together. Covered
# tests may be marked nocov only when together they reach none.
UNIQUE        ?=
UNIQUE_GROUP  ?=
cov-unique: $(BUILD)/tests.mk
	@python3 dv/cov/unique.py --build $(COV_BUILD) --exclusions dv/cov/exclusions.txt \
	  $(if $(UNIQUE_GROUP),--group) $(addprefix --check ,$(UNIQUE)) $(COV_TESTS)

ifeq ($(TEST_SIM),verilator)
# One build per testbench directory, made by the first test that uses it.
# The recipes run as recursive make, so the C++ compile of every build draws
# on the same JOBS slots. Each test result waits for its build, and the
# builds start with the testbench that has the most tests.
VTEST_FIRST   = $(firstword $(foreach test,$(TESTS),$(if $(filter $(1),$(call VTEST_DIR,$(test))),$(test))))
VTEST_DIRS    = $(shell printf '%s\n' $(foreach test,$(TESTS),$(call VTEST_DIR,$(test))) \
                  | sort | uniq -c | sort -k1,1nr -k2 | awk '{ print $$2 }')

define VTEST_RULE
$(1)/sim: FORCE | $$(BUILD)/tests.mk
	@mkdir -p $(1)
	+@( $$(call TEST_BUILD,$(2)) ) > $(1)/build.log 2>&1 \
	  || { tail -n 20 $(1)/build.log; echo "coverage: build of $(notdir $(1)) FAILED ($(1)/build.log)"; exit 1; }
endef

$(foreach dir,$(VTEST_DIRS),$(eval $(call VTEST_RULE,$(dir),$(call VTEST_FIRST,$(dir)))))
$(foreach test,$(TESTS),$(eval $(BUILD)/test/$(test).result: $(call VTEST_DIR,$(test))/sim))

cov-benches: $(addsuffix /sim,$(VTEST_DIRS))

# Coverage lengths: plusargs that shorten a long test under coverage only
$(BUILD)/lengths.mk: $(COV_LENGTHS) $(TEST_LIST)
	@mkdir -p $(@D)
	@awk 'FNR == NR { if (!/^[ \t]*(#|$$)/) listed[$$1] = 1; next } \
	  /^[ \t]*(#|$$)/ { next } \
	  !($$1 in listed) { printf "%s:%d: %s is not in $(TEST_LIST)\n", FILENAME, FNR, $$1 > "/dev/stderr"; bad = 1; next } \
	  { name = $$1; $$1 = ""; print name ".args +=" $$0 } END { exit bad }' $(TEST_LIST) $< > $@.tmp \
	  || { rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

-include $(BUILD)/lengths.mk
endif

# ============================================================================
# Synthesis
# ============================================================================

# The full default build against the slow corner. The run fails on negative
# setup slack, on untimed port bits or registers, on a figure missing from the
# summary and on the faults listed in SYNTH_FAULT.
SYNTH_TOP     := sno_top
SYNTH_CLOCKS  := clk tck
SYNTH_DIR     := $(BUILD)/synth/$(SYNTH_TOP)
SYNTH_SDC     := syn/$(SYNTH_TOP).sdc

# The sweep builds SNO_CFG_ROM, SNO_CFG_CAM, SNO_CFG_EDGE and SNO_CFG_MAX are
# synthesized too, so the ROM collar, the signature logic at M = 144, the CAM
# collars and the redundancy analysis at 4 spare rows, 2 spare columns and
# F = 16 are timed, the last also in the largest build of 8 controllers.
SYNTH_SWEEPS    ?= sno_top_rom sno_top_cam sno_top_edge sno_top_max
SYNTH_SWEEP_DIRS = $(addprefix $(BUILD)/synth/,$(SYNTH_SWEEPS))

# The flat netlist has no modules, so the cells of each unit are counted in a
# second run that keeps every module as a group of cells. Its netlist and
# slacks are not used. syn/units.txt names the modules of each unit.
SYNTH_UNIT_MAP    := syn/units.txt
SYNTH_UNIT_BUILDS ?= $(SYNTH_TOP)
SYNTH_UNIT_DIRS    = $(addprefix $(BUILD)/synth/units/,$(SYNTH_UNIT_BUILDS))

synth: $(SYNTH_DIR)/summary.txt $(SYNTH_SWEEP_DIRS:%=%/summary.txt) $(SYNTH_UNIT_DIRS:%=%/summary.txt)
	@status=0; \
	$(foreach build,$(SYNTH_TOP) $(SYNTH_SWEEPS),echo "synth: $(build)"; \
	  ( $(call SYNTH_CHECK,$(BUILD)/synth/$(build),$(SYNTH_CLOCKS)) ) || status=1;) \
	$(foreach build,$(SYNTH_UNIT_BUILDS),echo "synth: cells by unit of $(build)"; \
	  ( $(call SYNTH_UNITS,$(BUILD)/synth/units/$(build),$(BUILD)/synth/$(build)) ) || status=1;) \
	exit $$status

$(SYNTH_DIR)/summary.txt: rtl/$(SYNTH_TOP).f $(SYNTH_SDC) $(RTL_INPUTS) tools/synth.tcl
	$(call SYNTH_BUILD,$<,$(SYNTH_TOP))

$(BUILD)/synth/sno_top_%/summary.txt: rtl/builds/sno_top_%.f $(SYNTH_SDC) $(RTL_INPUTS) $(RTL_INPUTS_SWEEP) tools/synth.tcl
	$(call SYNTH_BUILD,$<,sno_top_$*)

$(BUILD)/synth/units/$(SYNTH_TOP)/summary.txt: rtl/$(SYNTH_TOP).f $(SYNTH_SDC) $(RTL_INPUTS) tools/synth.tcl
	$(call SYNTH_BUILD,$<,$(SYNTH_TOP) by unit,units)

$(BUILD)/synth/units/sno_top_%/summary.txt: rtl/builds/sno_top_%.f $(SYNTH_SDC) $(RTL_INPUTS) $(RTL_INPUTS_SWEEP) tools/synth.tcl
	$(call SYNTH_BUILD,$<,sno_top_$* by unit,units)

# $(call SYNTH_BUILD,list,label[,units]): the recipe of one run
define SYNTH_BUILD
@rm -rf $(@D) && mkdir -p $(@D)
@test -d "$(ASAP7_LIB_DIR)" || { echo "synth: no ASAP7 libraries in '$(ASAP7_LIB_DIR)'"; exit 1; }
@echo "synth: $(2), log in $(@D)/synth.log"
@start=$$(date +%s); \
$(call SYNTH_RUN,$(1),$(SYNTH_TOP),$(SYNTH_SDC),$(SYNTH_CLOCKS),$(@D),$(3)) > $(@D)/synth.log 2>&1 \
  || { tail -n 20 $(@D)/synth.log; rm -f $@; echo "synth: FAILED ($(@D)/synth.log)"; exit 1; }; \
echo "synth: $(2) done in $$(( $$(date +%s) - start )) s"
endef

# $(call SYNTH_CHECK,dir,clocks)
define SYNTH_CHECK
status=0; summary=$(1)/summary.txt; \
[ -s $$summary ] || { echo "synth: no summary in $(1)"; exit 1; }; \
grep -E '$(SYNTH_FINDING)' $(1)/synth.log | cut -c1-200 || true; \
if grep -Eq '$(SYNTH_FAULT)' $(1)/synth.log; then echo "synth: latch, loop or timing fault in $(1)/synth.log"; status=1; fi; \
for name in cells registers area unconstrained $(addprefix slack_,$(2)); do \
  value=$$(awk -v name=$$name '$$1 == name { print $$2 }' $$summary); \
  if ! [[ "$$value" =~ ^-?[0-9]+(\.[0-9]+)?$$ ]]; then \
    echo "synth: $$name not found ($${value:-missing})"; status=1; \
  elif [[ $$name == slack_* ]] && [[ "$$value" == -* ]]; then \
    printf '  %-16s %12s ps  NEGATIVE, see $(1)/paths_%s.rpt\n' $$name $$value $${name#slack_}; status=1; \
  elif [[ $$name == unconstrained ]] && [[ "$$value" != 0 ]]; then \
    printf '  %-16s %12s  FAIL, untimed ports and registers in $(1)/unconstrained.rpt\n' $$name $$value; \
    head -n 20 $(1)/unconstrained.rpt | sed 's/^/    /'; status=1; \
  else \
    printf '  %-16s %12s\n' $$name $$value; \
  fi; \
done; \
[ $$status -eq 0 ] && echo "synth: clean" || { echo "synth: FAILED"; exit 1; }
endef

# Cells by unit from the cells of each module path (SYNTH_CELL_PATHS). A
# path counts in the unit of its last module that syn/units.txt lists. The
# run fails on a line it cannot read, a path without a unit, a unit with no
# module in the report and units that do not add up to the total.
define UNITS_AWK
function commas(number,   text, tail) {
  text = sprintf("%d", number); tail = ""
  while (length(text) > 3) {
    tail = "," substr(text, length(text) - 2) tail
    text = substr(text, 1, length(text) - 3)
  }
  return text tail
}
FILENAME == map && /^[ \t]*(#|$$)/ { next }
FILENAME == map {
  module = $$1; $$1 = ""; unit = substr($$0, 2)
  if (!(unit in known)) { known[unit] = 1; order[++units] = unit }
  owner[module] = unit
  next
}
FNR == 1 && $$1 == "total" && NF == 2 && $$2 ~ /^[0-9]+$$/ { total = $$2; next }
NF != 2 || $$2 !~ /^[0-9]+$$/ || FNR == 1 {
  printf "synth: %s:%d: not a path and cell count: %s\n", FILENAME, FNR, $$0; failed = 1; next
}
{
  depth = split($$1, path, "/"); unit = ""
  for (level = depth; level >= 1 && unit == ""; level--)
    if (path[level] in owner) unit = owner[path[level]]
  if (unit == "") { printf "synth: %s is in no unit of %s\n", $$1, map; failed = 1; next }
  cells[unit] += $$2; sum += $$2
}
END {
  if (units == 0) { printf "synth: no units in %s\n", map; exit 1 }
  for (row = 1; row <= units; row++)
    if (order[row] in cells) printf "  %-28s %10s\n", order[row], commas(cells[order[row]])
    else { printf "  %-28s %10s  no module in the cell report\n", order[row], "-"; failed = 1 }
  if (total == "" || sum != total) { printf "synth: units add up to %d, total %s\n", sum, total; failed = 1 }
  else printf "  %-28s %10s\n", "Total", commas(total)
  if (flat ~ /^[0-9]+$$/ && flat > 0)
    printf "  %-28s %10s  (units run %+.1f %%)\n", "Flat netlist", commas(flat), 100 * (total - flat) / flat
  else { print "synth: no cell count of the flat run"; failed = 1 }
  exit failed
}
endef
export UNITS_AWK

# $(call SYNTH_UNITS,units dir,flat dir)
define SYNTH_UNITS
$(call SYNTH_CELL_PATHS,$(1)/cells.rpt) > $(1)/paths.txt \
  || { echo "synth: cell report $(1)/cells.rpt not read"; echo "synth: FAILED"; exit 1; }; \
flat=$$(awk '$$1 == "cells" { print $$2 }' $(2)/summary.txt 2>/dev/null || true); \
awk -v map=$(SYNTH_UNIT_MAP) -v flat="$$flat" "$$UNITS_AWK" $(SYNTH_UNIT_MAP) $(1)/paths.txt \
  && echo "synth: clean" || { echo "synth: FAILED"; exit 1; }
endef

# ============================================================================
# Layout
# ============================================================================

# Outside CI. The full build is past 40,000 cells, so layout runs on two
# parts under the same SDC and layout configuration: the reduced build of
# syn/sno_top_small.sv (1 controller of 4 collars, every array in flops) and
# the hub of the default build alone, whose repair table and fuse shadow are
# register file macros. A run fails on an unrouted net, a router DRC
# violation, negative setup or hold slack at either corner, a port without a
# minimum or maximum delay, an unconstrained endpoint, or a routed netlist
# that is not proved equal to the RTL.
PNR_TOPS      := sno_top_small sno_hub
PNR_CLOCKS    := clk_i tck_i
PNR_SOURCES.sno_top_small := syn/sno_top_small.f
PNR_SOURCES.sno_hub       := rtl/sno_hub.f

PNR_TARGETS   := $(addprefix pnr-,$(PNR_TOPS))

.PHONY: $(PNR_TARGETS)

pnr: $(PNR_TARGETS)

pnr-%: PNR_DIR = $(BUILD)/pnr/$*
pnr-%: PNR_REPORTS = $(PNR_DIR)/flow/reports/asap7/$*/base
pnr-%: PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/$*/base

$(PNR_TARGETS): pnr-%:
	@[ -n "$(PNR_SOURCES.$*)" ] || { echo "pnr: no sources for $*"; exit 1; }
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)/synth
	@echo "pnr: synthesis of $*, log in $(PNR_DIR)/synth/synth.log"
	@$(call SYNTH_RUN,$(PNR_SOURCES.$*),$*,$(SYNTH_SDC),$(SYNTH_CLOCKS),$(PNR_DIR)/synth) \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/synth/synth.log; echo "pnr: FAILED in synthesis"; exit 1; }
	@$(call SYNTH_CHECK,$(PNR_DIR)/synth,$(SYNTH_CLOCKS))
	@echo "pnr: layout of $*, log in $(PNR_DIR)/layout.log"
	@DESIGN_NAME=$* $(call LAYOUT_RUN,syn/config.mk,$(PNR_DIR)/flow,$(PNR_DIR)/synth/$*.v,$(SYNTH_SDC)) \
	  > $(PNR_DIR)/layout.log 2>&1 || { tail -n 20 $(PNR_DIR)/layout.log; echo "pnr: FAILED in layout"; exit 1; }
	@status=0; signoff=$(PNR_REPORTS)/signoff.txt; \
	for name in setup_WC hold_WC setup_BC hold_BC unrouted_nets macros \
	            inputs_without_delay outputs_without_delay unconstrained_endpoints; do \
	  value=$$(awk -v name=$$name '$$1 == name { print $$2 }' $$signoff 2>/dev/null); \
	  if ! [[ "$$value" =~ ^-?[0-9]+(\.[0-9]+)?$$ ]]; then echo "pnr: $$name not found ($${value:-missing})"; status=1; \
	  elif [[ $$name =~ ^(unrouted_nets|.*_without_delay|unconstrained_endpoints)$$ && $$value != 0 ]] \
	       || [[ "$$value" == -* ]]; then \
	    printf '  %-24s %12s  FAIL\n' $$name $$value; status=1; \
	  else printf '  %-24s %12s\n' $$name $$value; fi; \
	done; \
	if grep -q '^Warning' $(PNR_REPORTS)/constraints.rpt 2>/dev/null; then \
	  grep -v '^#' $(PNR_REPORTS)/constraints.rpt | head -n 20 | sed 's/^/    /'; fi; \
	drc=$(PNR_REPORTS)/5_route_drc.rpt; \
	if [ ! -f $$drc ]; then echo "pnr: no router DRC report"; status=1; \
	elif [ -s $$drc ]; then echo "pnr: router DRC violations in $$drc"; status=1; \
	else printf '  %-24s %12s\n' route_drc 0; fi; \
	echo "pnr: equivalence of the routed netlist, log in $(PNR_DIR)/equiv/run.log"; \
	if $(call EQUIV_RUN,$(PNR_DIR)/equiv,$*,$(PNR_RESULTS)/6_final.v,$(PNR_DIR)/synth/stages,$(PNR_CLOCKS),$(PNR_SOURCES.$*)); \
	then echo "  equivalence              proved"; else echo "  equivalence              FAIL"; status=1; fi; \
	[ $$status -eq 0 ] && echo "pnr $*: clean" || { echo "pnr $*: FAILED"; exit 1; }

# ============================================================================
# Gate-level simulation
# ============================================================================

# Outside CI. The reduced build is synthesized as for layout, and the
# top-level testbench runs its gate_session test in ports-only mode
# (dv/gate/tb_gate.f), first on the RTL and then on the netlist from X. A run
# fails on a non-zero exit, a FAIL line, a missing PASS line or GATE_TIMEOUT.
GATE_TOP      := sno_top_small
GATE_DIR      := $(BUILD)/gate
GATE_TEST     := +test=gate_session
GATE_SEED     ?= 1
GATE_TIMEOUT  ?= 14400

# $(call GATE_VERDICT,label,log): after a run that left rc and start set
define GATE_VERDICT
seconds=$$(( $$(date +%s) - start )); \
if [ $$rc -ne 0 ] || grep -q '^FAIL' $(2) || ! grep -q '^PASS' $(2); then \
  grep -E '^(FAIL|INFO)' $(2) | head -n 20; \
  echo "gate: $(1) FAILED, exit $$rc after $$seconds s ($(2))"; exit 1; fi; \
grep -E '^(PASS|INFO)' $(2) | sed 's/^/  /'; echo "gate: $(1) clean in $$seconds s"
endef

gate:
	@rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)/synth
	@echo "gate: RTL of $(GATE_TOP), log in $(GATE_DIR)/rtl.log"
	@start=$$(date +%s); rc=0; \
	timeout -k 10 $(GATE_TIMEOUT) $(call SIM_RUN,dv/gate/tb_gate_rtl.f,tb_top,$(GATE_SEED),,$(GATE_TEST)) \
	  > $(GATE_DIR)/rtl.log 2>&1 || rc=$$?; \
	$(call GATE_VERDICT,RTL,$(GATE_DIR)/rtl.log)
	@echo "gate: synthesis of $(GATE_TOP), log in $(GATE_DIR)/synth/synth.log"
	@$(call SYNTH_RUN,$(PNR_SOURCES.$(GATE_TOP)),$(GATE_TOP),$(SYNTH_SDC),$(SYNTH_CLOCKS),$(GATE_DIR)/synth) \
	  > $(GATE_DIR)/synth/synth.log 2>&1 || { tail -n 20 $(GATE_DIR)/synth/synth.log; echo "gate: FAILED in synthesis"; exit 1; }
	@echo "gate: netlist from X, log in $(GATE_DIR)/netlist.log"
	@start=$$(date +%s); rc=0; \
	timeout -k 10 $(GATE_TIMEOUT) $(call GATE_SIM_RUN,rtl/sno_rom_pkg.sv rtl/sno_pkg.sv $(GATE_DIR)/synth/$(GATE_TOP).v,-f dv/gate/tb_gate.f $(GATE_TEST),tb_top,$(GATE_SEED)) \
	  > $(GATE_DIR)/netlist.log 2>&1 || rc=$$?; \
	$(call GATE_VERDICT,netlist,$(GATE_DIR)/netlist.log)

# ============================================================================
# Formal
# ============================================================================

include dv/formal/formal.mk

# ============================================================================
# Reference model, mutants and formatting
# ============================================================================

model:
	$(MAKE) -C model

mutants: | $(BUILD)/tests.mk
	@BUILD=$(BUILD) JOBS=$(JOBS) RECORD=$(RECORD) BASELINE="$(BASELINE)" dv/mutants/run.sh

# Outside CI. Reruns the eqy proofs of the rows marked equivalent, one file
# per row in dv/mutants/eqy/ (M26_max.eqy is a further file of row M26), each on
# rtl/ against a copy with the row applied.
mutant-proofs:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/mutants/eqy/prove.sh

format-check:
	@status=0; \
	for file in $(wildcard rtl/*.sv); do \
	  verible-verilog-format --verify $$file || status=1; \
	done; \
	[ $$status -eq 0 ] && echo "format-check: clean" || { echo "format-check: FAILED"; exit 1; }

clean:
	rm -rf $(BUILD)

FORCE:
