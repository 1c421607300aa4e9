# lehira-dmc build and test entry points
SHELL := /bin/bash
JOBS ?= $(shell nproc)
BUILD := build
RTLDIR ?= rtl
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_FULL := $(patsubst rtl/%,$(RTLDIR)/%,$(shell grep -v "^#" rtl/lh_top.f))
# units that are built and unit-tested but not yet instantiated in lh_top, linted on their own (none at present)
RTL_UNITS :=
RTL_DEFINES_REDUCED := +define+LH_REDUCED

# testbench build: timing, assertions, random initial state
# -O1 for the fast-path code only: the __Slow files (constructors, static and initial settle)
# run once at start-up, so they are compiled without optimization
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -I$(RTLDIR) -Isw -Idv/chk \
	-CFLAGS "-I$(CURDIR)/sw -I$(CURDIR)/dv/cmodel" -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

# line, branch and cover-point coverage in every test build but top_plain, COVERAGE=0 leaves it
# out of all of them (mutant runs)
VFLAGS_PLAIN := $(VFLAGS)
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
VFLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
endif

TESTS :=
XFAIL_FILE := dv/known_issues.txt

# The runtime library of Verilator is compiled once per set of flags and copied into every later
# build from the object cache (OBJCACHE_SCOPE=global). Mutant builds set both variables and cache
# every object.
OBJCACHE ?= $(CURDIR)/scripts/objcache.sh
MUTANT_OBJCACHE ?= $(CURDIR)/$(BUILD)/objcache
OBJCACHE_SCOPE ?= global
export OBJCACHE MUTANT_OBJCACHE OBJCACHE_SCOPE

# vbuild(build, top, sources, extra verilator flags, flags instead of VFLAGS): one testbench binary
# sources name rtl files as $(RTLDIR)/file.v so that mutants can swap the rtl folder
define vbuild
$(BUILD)/$(1)/V$(2): $(3) $(RTLDIR)/lh_defs.vh
	@mkdir -p $(BUILD)/$(1)
	@scripts/timed.sh $(BUILD)/times/build.$(1) $(VERILATOR) $(or $(5),$(VFLAGS)) $(4) --top-module $(2) -Mdir $(BUILD)/$(1) -o V$(2) $(3) \
		> $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
endef

# vtest_shared(name, build, top, plusargs): one run of the binary of another test, with its own
# log, result and coverage data in $(BUILD)/name
define vtest_shared
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $(BUILD)/$(2)/V$(3)
	@mkdir -p $(BUILD)/$(1)
	@BUILD=$(BUILD) RUN_LIMIT=$(or $(RUN_LIMIT_$(1)),900) scripts/run_test.sh $(1) $(BUILD)/$(2)/V$(3) +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),7) $(4)
endef

# vtest(name, top, sources, plusargs, extra verilator flags): one self-checking simulation
# with its own binary
define vtest
$(call vbuild,$(1),$(2),$(3),$(5))
$(call vtest_shared,$(1),$(1),$(2),$(4))
endef

include $(sort $(wildcard dv/mk/*.mk))

.PHONY: ci all lint lint-verilator lint-slang lint-tiles synth-unit test elab model mutants clean synth pnr coverage
all: lint test elab

# The top-level tests and the unit tests go to two makes that share the job slots. One make
# waits for a free slot at the goal it has reached, so from a single list the top-level runs
# would start only once every unit build had been started.
TOP_TESTS = $(filter top_%,$(TESTS))
UNIT_TESTS = $(filter-out top_%,$(TESTS))

.PHONY: tests-top tests-unit
test:
	@rm -f $(BUILD)/results/* $(BUILD)/units.done
	@mkdir -p $(BUILD)/results
	@start=$$(date +%s); \
		$(MAKE) --no-print-directory -k -j $(JOBS) tests-top tests-unit; \
		echo "make test: $$(( $$(date +%s) - start )) s"; \
		scripts/summarize.sh $(BUILD)/results $(XFAIL_FILE) $(TESTS)

tests-top:
	@$(if $(TOP_TESTS),$(MAKE) --no-print-directory -k $(addprefix test-,$(TOP_TESTS)))

# units.done tells .ci/run that the mutant stage can take its baselines from the results
tests-unit:
	@$(if $(UNIT_TESTS),$(MAKE) --no-print-directory -k $(addprefix test-,$(UNIT_TESTS));) \
		touch $(BUILD)/units.done

# merges the data files that make test left and reports, it builds and runs nothing
# tests without rtl and the runs of top_plain write no data
COV_NONE := lh_ras_model lh_rh_model lh_rh_benign $(TOP_PLAIN)

coverage:
	@scripts/coverage.py --build $(BUILD) --known $(XFAIL_FILE) --exclusions dv/coverage/exclusions.txt \
		--filelist rtl/lh_top.f --covers "dv/chk/*_cover.sv" --none "$(COV_NONE)" $(TESTS)

lint: lint-verilator lint-slang lint-tiles

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/verilator.vlt $(RTL_FULL) --top-module lh_top
	$(VERILATOR) --lint-only -Wall -Irtl $(RTL_DEFINES_REDUCED) rtl/lint/verilator.vlt $(RTL_FULL) --top-module lh_top
	for u in $(RTL_UNITS); do \
		$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/verilator.vlt rtl/$$u.v --top-module $$u || exit 1; \
		$(VERILATOR) --lint-only -Wall -Irtl $(RTL_DEFINES_REDUCED) rtl/lint/verilator.vlt rtl/$$u.v --top-module $$u || exit 1; \
	done

# the ASAP7 tile build of the RAM wrapper in the shapes it is used in
RAM_SHAPES := 688:256:8:688 688:32:5:688 576:32:5:8 576:32:5:576 512:32:5:512 640:16:4:640 76:64:6:76
lint-tiles:
	@for shape in $(RAM_SHAPES); do \
		set -- $$(echo $$shape | tr : ' '); \
		$(VERILATOR) --lint-only -Wall -Irtl +define+LH_ASAP7_RAM rtl/lint/verilator.vlt dv/models/fakeregfile_*.v \
			rtl/lh_ram_1r1w.v --top-module lh_ram_1r1w -GWIDTH=$$1 -GDEPTH=$$2 -GADDR_W=$$3 -GMASK_GRAN=$$4 || exit 1; \
	done

lint-slang:
	$(SLANG) -q --std 1364-2005 -Irtl --top lh_top $(RTL_FULL)
	$(SLANG) -q --std 1364-2005 -Irtl -DLH_REDUCED --top lh_top $(RTL_FULL)
	for u in $(RTL_UNITS); do \
		$(SLANG) -q --std 1364-2005 -Irtl --top $$u rtl/$$u.v || exit 1; \
		$(SLANG) -q --std 1364-2005 -Irtl -DLH_REDUCED --top $$u rtl/$$u.v || exit 1; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/full.log -c syn/elab.tcl
	LH_REDUCED=1 $(YOSYS) -q -l $(BUILD)/elab/reduced.log -c syn/elab.tcl

model:
	$(MAKE) -C dv/murphi

# sby_task(name, task): one SymbiYosys task of formal/name.sby, anything but PASS fails
FORMAL_TIMEOUT ?= 240
# the bypass lemma took 550 s on a loaded machine once the row claim was in the row picker
FORMAL_TIMEOUT_lh_sched_formal_bypass ?= 1800
define sby_task
	@mkdir -p $(BUILD)/formal
	@cd formal && timeout $(or $(FORMAL_TIMEOUT_$(1)_$(2)),$(FORMAL_TIMEOUT)) sby -f -d $(abspath $(BUILD))/formal/$(1)_$(2) $(1).sby $(2) \
		> $(abspath $(BUILD))/formal/$(1)_$(2).log 2>&1; \
		grep -a -E "summary: (successful|engine_|  failed|  reached|  unreached|Elapsed clock)|DONE" \
		$(abspath $(BUILD))/formal/$(1)_$(2).log; \
		grep -a -q "DONE (PASS, rc=0)" $(abspath $(BUILD))/formal/$(1)_$(2).log \
		|| (echo "FAIL $(1) $(2)"; exit 1)
endef

# tracker, mitigation and scheduler RTL at small sizes, and the tracking algorithm model
# every group runs, and any task that did not pass fails the target
.PHONY: formal formal-full formal-rh formal-mit formal-mit-env formal-sched formal-age formal-arb formal-col formal-model formal-model-prove formal-model-sim
formal:
	@$(MAKE) --no-print-directory -k formal-rh formal-mit formal-mit-env formal-age formal-col formal-arb \
		formal-sched-insert formal-sched-bypass formal-sched-cover formal-model

# tasks over the CI budget of the formal target, or not yet passing, join this one
formal-full: formal
	@$(MAKE) --no-print-directory -k formal-sched-bound

formal-rh: $(addprefix formal-rh-,prove both cover)

formal-rh-%:
	$(call sby_task,lh_rh_formal,$*)

formal-mit: $(addprefix formal-mit-,room serve served gap bound cover)

formal-mit-%:
	$(call sby_task,lh_mit_formal,$*)

# the row picker and bank timers against the contract that lh_mit_formal assumes
formal-mit-env: $(addprefix formal-mit-env-,contract cover)

formal-mit-env-%:
	$(call sby_task,lh_mit_env,$*)

formal-sched: $(addprefix formal-sched-,bound insert bypass cover)

formal-sched-%:
	$(call sby_task,lh_sched_formal,$*)

formal-age: $(addprefix formal-age-,order order8)

formal-age-%:
	$(call sby_task,lh_sched_age_formal,$*)

formal-col: $(addprefix formal-col-,turn cover)

formal-col-%:
	$(call sby_task,lh_sched_col_formal,$*)

formal-arb: $(addprefix formal-arb-,grant stable)

formal-arb-%:
	$(call sby_task,lh_sched_arb_formal,$*)

formal-model: formal-model-prove formal-model-sim

formal-model-prove:
	$(call sby_task,lh_rh_seq,prove)

formal-model-sim:
	@mkdir -p $(BUILD)/formal
	@start=$$(date +%s); \
	$(VERILATOR) --binary --assert -j 1 -Wno-fatal -Wno-lint -Wno-style -Idv/chk --top-module tb_lh_rh_seq \
		-Mdir $(BUILD)/formal/tb_lh_rh_seq -o Vtb_lh_rh_seq formal/lh_rh_seq.v dv/chk/lh_rh_seq_chk.sv \
		formal/tb_lh_rh_seq.sv > $(BUILD)/formal/tb_lh_rh_seq.build.log 2>&1 \
		|| { tail -20 $(BUILD)/formal/tb_lh_rh_seq.build.log; echo "FAIL tb_lh_rh_seq build"; exit 1; }; \
	$(BUILD)/formal/tb_lh_rh_seq/Vtb_lh_rh_seq +seed=7 > $(BUILD)/formal/tb_lh_rh_seq.log 2>&1; \
	grep -a -E "^(PASS|FAIL)|Error" $(BUILD)/formal/tb_lh_rh_seq.log; \
	echo "tb_lh_rh_seq build and run: $$(( $$(date +%s) - start )) s"; \
	grep -q "^PASS" $(BUILD)/formal/tb_lh_rh_seq.log || { echo "FAIL tb_lh_rh_seq"; exit 1; }

# the OpenROAD flow of the build machine, unless FLOW_HOME names another
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

# ASAP7 synthesis and slow-corner timing, LH_BUILD=full or reduced (outside CI)
synth:
	syn/synth.sh

# one unit alone, for example make synth-unit UNIT=lh_bank; LH_UNIT_SIZE=reduced
# builds a unit of syn/sizes.mk at its reduced size
synth-unit:
	@test -n "$(UNIT)" || (echo "synth-unit needs UNIT"; exit 1)
	LH_UNIT=$(UNIT) syn/synth.sh

# layout unit by unit, for example make pnr UNIT=lh_ref, outside CI; without
# UNIT every unit of PNR_UNITS in turn, then one table. The units of
# syn/sizes.mk are past the 40,000 cells that the flow routes on the build
# machine, so they are laid out at their reduced sizes. lh_subch_shell and
# lh_top_shell hold the logic of lh_subch and lh_top outside their units.
include syn/sizes.mk
PNR_UNITS ?= lh_map lh_ref lh_phy lh_csr lh_rh lh_bank lh_ecc lh_pm lh_scrub lh_axi lh_mit lh_sched \
	lh_subch_shell lh_top_shell
pnr_size = $(if $(filter $(1),$(LH_REDUCED_UNITS)),reduced,full)
pnr_layout = $(1)$(if $(filter $(1),$(LH_REDUCED_UNITS)),_reduced)
pnr:
	@if [ -n "$(UNIT)" ]; then \
		LH_BUILD_DIR=$(abspath $(BUILD)) LH_UNIT=$(UNIT) LH_UNIT_SIZE=$(call pnr_size,$(UNIT)) syn/pnr.sh; \
	else \
		status=0; \
		$(foreach unit,$(PNR_UNITS),LH_BUILD_DIR=$(abspath $(BUILD)) LH_UNIT=$(unit) LH_UNIT_SIZE=$(call pnr_size,$(unit)) syn/pnr.sh || status=1;) \
		python3 syn/pnr_report.py $(BUILD) $(foreach unit,$(PNR_UNITS),$(call pnr_layout,$(unit))) || status=1; \
		exit $$status; \
	fi

# the CI command: lint, test, elab, coverage, formal and mutants with their stages overlapped
ci:
	scripts/ci.sh

mutants:
	MUTANT_JOBS=$(or $(MUTANT_JOBS),3) scripts/mutants.sh ci

clean:
	rm -rf $(BUILD)
