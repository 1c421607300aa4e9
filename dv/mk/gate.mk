# gate-level tests of synthesized and routed netlists, outside CI (make gate)
ASAP7_VERILOG = $(FLOW_HOME)/platforms/asap7/verilog
ASAP7_CELLS = $(wildcard $(ASAP7_VERILOG)/stdcell/asap7sc7p5t_*.v)
GATE_NETLIST ?= $(BUILD)/synth_reduced/results/asap7/lehira_reduced/base/1_2_yosys.v
GATE_UNITS ?= lh_map
# loading the reduced netlist alone takes Icarus several minutes, past the limit of run_test.sh
GATE_RESET_TIMEOUT ?= 3600

# the cell models carry specify blocks and mix timescales with the testbench
GATE_VFLAGS := --binary --timing -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
	--x-initial unique --x-assign unique -I$(RTLDIR) -Isw -CFLAGS "-I$(CURDIR)/sw -I$(CURDIR)/dv/cmodel" -CFLAGS -O0

.PHONY: gate gate-reset gate-cells gate-top gate-top-rtl $(addprefix gate-,$(GATE_UNITS))
gate:
	@status=0; \
	$(MAKE) --no-print-directory gate-reset || status=1; \
	$(MAKE) --no-print-directory gate-cells || status=1; \
	$(MAKE) --no-print-directory gate-top-rtl || status=1; \
	$(MAKE) --no-print-directory gate-top || status=1; \
	for unit in $(GATE_UNITS); do $(MAKE) --no-print-directory gate-$$unit || status=1; done; \
	exit $$status

# reduced build from X in Icarus: every control output known after reset
gate-reset:
	@test -n "$(FLOW_HOME)" || (echo "gate-reset needs FLOW_HOME"; exit 1)
	@test -f $(GATE_NETLIST) || (echo "no netlist $(GATE_NETLIST), run make synth LH_BUILD=reduced"; exit 1)
	@mkdir -p $(BUILD)/gate_reset
	@iverilog -g2005 -DLH_REDUCED -I$(RTLDIR) -s tb_lh_gate_reset -o $(BUILD)/gate_reset/sim.vvp \
		dv/gate/tb_lh_gate_reset.v $(GATE_NETLIST) $(ASAP7_CELLS) dv/models/fakeregfile_*.v \
		> $(BUILD)/gate_reset/build.log 2>&1 || (grep -v "^.*: sorry: ifnone" $(BUILD)/gate_reset/build.log | tail -20; exit 1)
	@mkdir -p $(BUILD)/results
	@timeout $(GATE_RESET_TIMEOUT) vvp -n $(BUILD)/gate_reset/sim.vvp > $(BUILD)/gate_reset/run.log 2>&1; \
		if grep -q "^TEST PASSED" $(BUILD)/gate_reset/run.log; then \
			echo PASS > $(BUILD)/results/gate_reset; echo "PASS gate_reset"; \
		else \
			echo FAIL > $(BUILD)/results/gate_reset; echo "FAIL gate_reset (log $(BUILD)/gate_reset/run.log)"; \
			tail -20 $(BUILD)/gate_reset/run.log; exit 1; \
		fi

# plain functional models of the ASAP7 cells, written from the Liberty files and compared with the
# stock models over every input value (combinational) or 4,000 random steps (sequential)
ASAP7_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_CELLS := $(BUILD)/gate_cells/lh_gate_cells.v

.PHONY: gate-cells
gate-cells:
	@test -n "$(FLOW_HOME)" || (echo "gate-cells needs FLOW_HOME"; exit 1)
	@mkdir -p $(BUILD)/gate_cells/check
	@python3 dv/gate/lh_gate_cells.py --lib-dir $(ASAP7_LIBS) --output $(GATE_CELLS)
	@python3 dv/gate/lh_gate_cells.py --lib-dir $(ASAP7_LIBS) --prefix plain_ \
		--output $(BUILD)/gate_cells/check/cells.v --check $(BUILD)/gate_cells/check/tb_lh_gate_cells.v > /dev/null
	@$(VERILATOR) $(GATE_VFLAGS) --top-module tb_lh_gate_cells -Mdir $(BUILD)/gate_cells/check -o Vtb_lh_gate_cells \
		$(BUILD)/gate_cells/check/tb_lh_gate_cells.v $(BUILD)/gate_cells/check/cells.v $(ASAP7_CELLS) \
		> $(BUILD)/gate_cells/check/build.log 2>&1 || (tail -40 $(BUILD)/gate_cells/check/build.log; exit 1)
	@BUILD=$(BUILD) scripts/run_test.sh gate_cells $(BUILD)/gate_cells/check/Vtb_lh_gate_cells; \
		grep -q PASS $(BUILD)/results/gate_cells

# top-level testbench of the reduced build in mode random, on the netlist and on the rtl: 64 rounds
# of random bursts from the four ports under backpressure, every B and R response and every read
# beat checked against the C memory model, no timing violation in the DRAM model and every port
# idle at the end. LH_GATE leaves out the checker binds and the modes that read internal signals.
# The netlist is built with the plain cell models, which Verilator builds in less memory and
# simulates many times faster than the stock ones. GATE_TOP_CELLS=stock uses the stock models.
GATE_TOP_MODE ?= random
GATE_TOP_CELLS ?= plain
GATE_TOP_TIMEOUT ?= 7200
GATE_TOP_SRC = $(filter-out dv/chk/% $(TOP_RTL),$(TOP_SRC))
GATE_TOP_VFLAGS = $(GATE_VFLAGS) -Idv/tb --output-groups 24 --output-split-cfuncs 1000 --stats \
	+define+LH_REDUCED +define+LH_GATE

# gate_top(test, design, check): build tb_lh_top against the design files, check the build and
# run the mode
define gate_top
$(subst _,-,$(1)):
	@mkdir -p $(BUILD)/$(1)
	@$(VERILATOR) $(GATE_TOP_VFLAGS) --top-module tb_lh_top -Mdir $(BUILD)/$(1) -o Vtb_lh_top \
		$$(GATE_TOP_SRC) $(2) > $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
	@$(3)
	@BUILD=$(BUILD) RUN_LIMIT=$(GATE_TOP_TIMEOUT) scripts/run_test.sh $(1) $(BUILD)/$(1)/Vtb_lh_top \
		+verilator+rand+reset+2 +verilator+seed+$(or $(SEED),7) +mode=$(GATE_TOP_MODE); \
		grep -q PASS $(BUILD)/results/$(1)
endef

# Verilator inlines a module of one instance, and read_slang gives every instance a module of
# its own, so the netlist is built as one flat module unless its larger modules are
# hierarchical blocks (GATE_TOP_HIER=1, the default). dv/gate/lh_gate_netlist.py renames the
# modules, merges those of the same body and lists the blocks in hier.vlt. The modules are read
# from a library folder, so that each block's build parses only its own modules.
GATE_TOP_HIER ?= 1
GATE_TOP_HIER_CELLS ?= 2000
GATE_TOP_DESIGN = $(if $(filter 1,$(GATE_TOP_HIER)),--hierarchical $(BUILD)/gate_top/hier.vlt \
	-y $(BUILD)/gate_top/netlist $(BUILD)/gate_top/netlist/lh_top.v,$(GATE_NETLIST))

# Verilator also looks for modules in the include folders, so a netlist module named as an RTL
# module would be taken from rtl/ without a word. The build fails if it read any RTL module.
GATE_TOP_FILES = $(BUILD)/gate_top/Vtb_lh_top__verFiles.dat
GATE_TOP_CHECK = test -f $(GATE_TOP_FILES) || { echo "no file list $(GATE_TOP_FILES)"; exit 1; }; \
	if grep -q '"$(RTLDIR)/lh_[a-z0-9_]*\.v"' $(GATE_TOP_FILES); then \
	echo "gate-top read RTL modules:"; grep -o '"$(RTLDIR)/lh_[a-z0-9_]*\.v"' $(GATE_TOP_FILES); \
	echo FAIL > $(BUILD)/results/gate_top; exit 1; fi

# the source lists of dv/mk/top.mk are read when the recipe runs
$(eval $(call gate_top,gate_top_rtl,$$(TOP_RTL),true))
$(eval $(call gate_top,gate_top,$$(GATE_TOP_DESIGN) $$(if $$(filter stock,$$(GATE_TOP_CELLS)),$$(ASAP7_CELLS),$$(GATE_CELLS)) \
	dv/models/fakeregfile_*.v,$$(GATE_TOP_CHECK)))

gate-top: gate-netlist $(if $(filter stock,$(GATE_TOP_CELLS)),,gate-cells) $(if $(filter 1,$(GATE_TOP_HIER)),gate-top-netlist)

.PHONY: gate-top-netlist
gate-top-netlist: gate-netlist
	@mkdir -p $(BUILD)/gate_top
	@python3 dv/gate/lh_gate_netlist.py $(GATE_NETLIST) --min-cells $(GATE_TOP_HIER_CELLS) \
		--output $(BUILD)/gate_top/netlist --config $(BUILD)/gate_top/hier.vlt

.PHONY: gate-netlist
gate-netlist:
	@test -n "$(FLOW_HOME)" || (echo "the cell models need FLOW_HOME"; exit 1)
	@test -f $(GATE_NETLIST) || (echo "no netlist $(GATE_NETLIST), run make synth LH_BUILD=reduced"; exit 1)

# gate_unit(unit, top, sources): the unit's own testbench on its routed netlist, in Verilator
define gate_unit
gate-$(1):
	@test -n "$(FLOW_HOME)" || (echo "gate-$(1) needs FLOW_HOME"; exit 1)
	@test -f $(BUILD)/pnr_$(1)/results/asap7/unit_$(1)/base/6_final.v || (echo "no layout of $(1), run make pnr UNIT=$(1)"; exit 1)
	@mkdir -p $(BUILD)/gate_$(1)
	@$(VERILATOR) $(GATE_VFLAGS) --top-module $(2) -Mdir $(BUILD)/gate_$(1) -o V$(2) $(3) \
		$(BUILD)/pnr_$(1)/results/asap7/unit_$(1)/base/6_final.v $(ASAP7_CELLS) \
		> $(BUILD)/gate_$(1)/build.log 2>&1 || (tail -40 $(BUILD)/gate_$(1)/build.log; exit 1)
	@BUILD=$(BUILD) scripts/run_test.sh gate_$(1) $(BUILD)/gate_$(1)/V$(2) +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),7); \
		grep -q PASS $(BUILD)/results/gate_$(1)
endef

$(eval $(call gate_unit,lh_map,tb_lh_map,dv/tb/tb_lh_map.sv $(MAP_MODEL)))
$(eval $(call gate_unit,lh_csr,tb_lh_csr,dv/tb/tb_lh_csr.sv dv/cmodel/lh_csr_test.c $(MAP_MODEL)))
