# Mudflat-LSU build, check and test targets.

BUILDS  := large small
PYTHON  ?= python3
JOBS    ?= $(shell nproc)
export TMPDIR ?= /tmp

VERILATOR_LINT := verilator --lint-only -Wall lint/verilator.vlt
TOPS           := lsu tlb
ELAB_DIR       ?= build/elab

.PHONY: lint elab test model synth pnr gate mutants ci clean formal coverage

lint:
	@set -e; for top in $(TOPS); do for build in $(BUILDS); do \
	  echo "lint: verilator mfl_$$top $$build"; \
	  $(VERILATOR_LINT) --top-module mfl_$$top -f rtl/mfl_$${top}_$$build.f; \
	  echo "lint: slang mfl_$$top $$build"; \
	  slang --top mfl_$$top -Werror -f rtl/mfl_$${top}_$$build.f; \
	done; done

elab:
	@set -e; mkdir -p $(ELAB_DIR); for top in $(TOPS); do for build in $(BUILDS); do \
	  echo "elab: yosys mfl_$$top $$build"; \
	  sed -e "s/@BUILD@/$$build/g" -e "s/@TOP@/$$top/g" syn/elab.ys.in > $(ELAB_DIR)/$${top}_$$build.ys; \
	  yosys -q -l $(ELAB_DIR)/$${top}_$$build.log -s $(ELAB_DIR)/$${top}_$$build.ys; \
	done; done

test:
	$(PYTHON) -m pytest -q -n $(JOBS) dv

model:
	bash model/run.sh

# Line and branch coverage of the whole test suite, merged per build. The
# simulators under build/coverage/sim are kept and the run folders cleared.
coverage:
	mkdir -p build/coverage
	find build/coverage -mindepth 1 -maxdepth 1 ! -name sim -exec rm -rf {} +
	@MFL_COVERAGE=1 $(PYTHON) -m pytest -q -n $(JOBS) dv; tests=$$?; \
	  $(PYTHON) scripts/coverage_report.py build/coverage; report=$$?; \
	  if [ $$tests -ne 0 ]; then echo "coverage: the test suite failed"; fi; \
	  [ $$tests -eq 0 ] && [ $$report -eq 0 ]

# Unbounded proofs of the SQ forwarding and of the drain to the L1, and the
# same harnesses in Verilator with random stimulus.
formal:
	FORMAL_JOBS=$(JOBS) bash formal/run.sh

clean:
	rm -rf build

# Synthesis and pre-placement timing of one build with the stock OpenROAD flow.
# SYNTH_TOP picks the block (lsu or tlb), with the same config and SDC.
SYNTH_TOP   ?= lsu
SYNTH_BUILD ?= large
SYNTH_WORK  := $(CURDIR)/build/synth/$(if $(filter lsu,$(SYNTH_TOP)),,$(SYNTH_TOP)_)$(SYNTH_BUILD)
SYNTH_SOURCES = $(addprefix $(CURDIR)/,$(filter-out +define+%,$(shell cat rtl/mfl_$(SYNTH_TOP)_$(SYNTH_BUILD).f)))
SYNTH_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(shell cat rtl/mfl_$(SYNTH_TOP)_$(SYNTH_BUILD).f)))

synth:
	mkdir -p $(SYNTH_WORK)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYNTH_WORK) MFL_ROOT=$(CURDIR) MFL_BUILD=$(SYNTH_BUILD) MFL_TOP=mfl_$(SYNTH_TOP) \
	  MFL_SOURCES="$(SYNTH_SOURCES)" MFL_DEFINES="$(SYNTH_DEFINES)" \
	  NUM_CORES=$(JOBS) synth
	SYNTH_WORK=$(SYNTH_WORK) MFL_ROOT=$(CURDIR) MFL_TOP=mfl_$(SYNTH_TOP) sta -exit syn/timing.tcl > $(SYNTH_WORK)/timing.rpt; \
	  status=$$?; cat $(SYNTH_WORK)/timing.rpt; exit $$status
	@for corner in WC BC; do for check in max min; do \
	  grep -A3 -x "Worst $$check slack, corner $$corner" $(SYNTH_WORK)/timing.rpt | \
	    grep -q -E '^core_clock +-?[0-9.]+$$' || { echo "synth: no worst $$check slack at $$corner"; exit 1; }; \
	  grep -A2 -x "Input to output paths, $$check, corner $$corner" $(SYNTH_WORK)/timing.rpt | \
	    grep -q -E '^No paths found|^i_[^ ]+ +o_[^ ]+ +-?[0-9.]+$$' || \
	    { echo "synth: no input to output $$check paths at $$corner"; exit 1; }; \
	done; done

# Layout of one unit with the stock OpenROAD flow, at the sizes of one build,
# with the synthesis SDC. PNR_UNIT names the module without its mfl_ prefix.
# Without it every unit of PNR_LAYOUTS is laid out in turn, cheapest first.
# The store queue and the load queue are past the size that routes here at
# the large build's sizes, so they are laid out at the small build's. The L1D
# is laid out whole at the small build's sizes, for its own arbitration logic
# and its RAM macros placed among its units, and unit by unit at the large
# build's. The top level's own logic (output selects and reset gating) is
# timed only in synthesis.
PNR_LAYOUTS := store_pipe:large alloc:large l1d_ack:large atomic:large l1d_probe:large \
               store_set:large l1d_state:large store_buffer:large l1d_arrays:large \
               load_pipe:large l1d_ctrl:large store_queue:small mshr:large \
               load_queue:small l1d:small
PNR_UNIT    ?=
PNR_BUILD   ?= large
PNR_CORES   ?= 4
PNR_WORK    := $(CURDIR)/build/pnr/$(PNR_UNIT)_$(PNR_BUILD)
PNR_SOURCES = $(addprefix $(CURDIR)/,$(filter-out +define+%,$(shell cat rtl/mfl_lsu_$(PNR_BUILD).f)))
PNR_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(shell cat rtl/mfl_lsu_$(PNR_BUILD).f)))
PNR_FLOW    = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk \
  WORK_HOME=$(PNR_WORK) MFL_ROOT=$(CURDIR) MFL_UNIT=$(PNR_UNIT) MFL_BUILD=$(PNR_BUILD) \
  MFL_SOURCES="$(PNR_SOURCES)" MFL_DEFINES="$(PNR_DEFINES)" NUM_CORES=$(PNR_CORES)

ifeq ($(PNR_UNIT),)
pnr:
	@failed=""; for layout in $(PNR_LAYOUTS); do \
	  $(MAKE) pnr PNR_UNIT=$${layout%:*} PNR_BUILD=$${layout#*:} || failed="$$failed $$layout"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi
else
pnr:
	mkdir -p $(PNR_WORK)
	$(PNR_FLOW) finish
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=7_corners
	$(PYTHON) scripts/pnr_report.py $(PNR_WORK)/logs/asap7/mfl_$(PNR_UNIT)_$(PNR_BUILD)/base \
	  $(PNR_WORK)/reports/asap7/mfl_$(PNR_UNIT)_$(PNR_BUILD)/base
endif

# Reset from X of the synthesized netlist in Icarus, with the platform's cell
# models. The netlist is synthesized first when it is missing.
GATE_BUILD   ?= small
GATE_WORK    := $(CURDIR)/build/gate/$(GATE_BUILD)
GATE_NETLIST := $(CURDIR)/build/synth/$(GATE_BUILD)/results/asap7/mfl_lsu_$(GATE_BUILD)/base/1_2_yosys.v
GATE_MODELS   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v) \
                $(wildcard $(CURDIR)/syn/models/*.v)

gate:
	test -f $(GATE_NETLIST) || $(MAKE) synth SYNTH_BUILD=$(GATE_BUILD)
	$(PYTHON) syn/gate_reset.py $(GATE_NETLIST) mfl_lsu $(GATE_WORK) $(GATE_MODELS)

# One top-level test on the synthesized netlist of the small build, outside CI.
# A netlist that exists is used as it is, so make synth renews it after an RTL
# change. The cells are modelled from their Liberty functions, because the
# flops of the PDK's Verilog models are clocked through a specify block, which
# Verilator ignores. Cells without a function are left out and fail the check.
GATE_FLAT    := build/gate/mfl_lsu_$(GATE_BUILD).v
GATE_LIBS     = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
                  AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
                  OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib \
                  SIMPLE_RVT_TT_nldm_211120.lib.gz)
GATE_MACROS  := $(wildcard $(CURDIR)/syn/models/*.v)

.PHONY: gate_test

$(GATE_NETLIST):
	$(MAKE) synth SYNTH_BUILD=$(GATE_BUILD)

$(GATE_FLAT): $(GATE_NETLIST)
	mkdir -p $(dir $@)
	yosys -q -l build/gate/flatten.log -p "read_liberty -ignore_miss_func $(GATE_LIBS); \
	  read_verilog -lib $(GATE_MACROS); read_verilog $<; hierarchy -check -top mfl_lsu; \
	  flatten -noscopeinfo; opt_clean; write_verilog -noattr $@"

gate_test: $(GATE_FLAT)
	MFL_GATE_NETLIST=$(CURDIR)/$(GATE_FLAT) MFL_GATE_MODELS="$(GATE_MACROS)" \
	  $(PYTHON) scripts/gate_test.py $(GATE_BUILD) test_random plain_mix

# Deliberate one-line faults, each applied to a copy of rtl/ and run against
# its test. MUTANT_UNITS limits the run to some units.
MUTANT_UNITS ?=

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) $(MUTANT_UNITS)

# What CI runs: the checks, the formal proofs, the test suite once in the
# coverage build (which also checks coverage and the cover points), and
# every mutant.
ci: lint elab formal coverage
	$(MAKE) mutants
