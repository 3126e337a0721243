# ============================================================================
# Makefile : lint, test and elaboration of Grommet-RSW
# ============================================================================

SHELL     := /bin/bash
BUILD     ?= build
JOBS      ?= $(shell nproc)
TOP_JOBS  ?= $(JOBS)
VERILATOR ?= verilator
SEED      ?= 1

export TMPDIR := /tmp

# Every simulation starts from random flop and RAM contents drawn from the
# run's seed. Verilator takes seed 0 as a fresh seed of its own on each run,
# so seeds start at 1.
ifneq ($(shell [[ '$(SEED)' =~ ^[1-9][0-9]*$$ ]] && echo valid),valid)
  $(error SEED must be a whole number of 1 or more)
endif
RAND_INIT := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Jobs off the path of the top-level build and its tests run at a lower
# priority. The top level verilates in one thread for several minutes, and
# it would otherwise share its core with the compilers of the other builds.
BACKGROUND ?= nice -n 10

# ccache, where present, lets mutant and test rebuilds reuse unchanged objects
OBJCACHE         ?= $(shell command -v ccache 2> /dev/null)
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

RTL_F := rtl/grm.f
CHK_F := rtl/grm_chk.f
TB_F  := dv/tb/tb.f

# The generated C++ of the whole switch is large, so it is split finely and
# compiled with light optimization to keep the build short. Verilator joins
# the split files again into one file per build job unless the output groups
# are turned off, and each joined file of the top level took over 20 minutes.
# Every testbench is built once, with line and cover coverage, and each test
# run writes its data for make coverage.
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique \
          --coverage-line --coverage-user \
          --output-split 20000 --output-split-cfuncs 1000 --output-groups 0 \
          -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(OBJCACHE)"

.PHONY: all lint test elab unit top coverage latency rate throughput isolation min_packet release mutants formal clean

all: lint test elab

# ============================================================================
# Lint
# ============================================================================
# Verilator lints the shipped build, slang also the build with the checkers
lint:
	$(BACKGROUND) $(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module grm_top
	slang -q -f $(RTL_F) --top grm_top
	slang -q -f $(RTL_F) -f $(CHK_F) --top grm_top
	@echo "lint passed"

# ============================================================================
# Elaboration: no latch, loop, undriven or multiply driven net
# ============================================================================
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl

# ============================================================================
# Formal proofs at three ports and two VCs, four tasks at a time
# ============================================================================
FORMAL_TASKS := dv/formal/grm_fv_secded.sby:prove dv/formal/grm_fv_xbar.sby:prove \
                dv/formal/grm_fv.sby:cover dv/formal/grm_fv.sby:data \
                dv/formal/grm_fv.sby:count dv/formal/grm_fv.sby:latency

formal:
	$(BACKGROUND) scripts/run_formal.sh $(abspath $(BUILD))/formal $(FORMAL_TASKS)

# ============================================================================
# Simulation
# ============================================================================
$(BUILD)/unit/%/Vtb: $(shell cat $(RTL_F) $(CHK_F)) $(wildcard dv/unit/*/* dv/formal/*.sv)
	mkdir -p $(@D)
	start=$$SECONDS; \
	$(BACKGROUND) $(VERILATOR) $(VFLAGS) --build-jobs $(JOBS) -f $(RTL_F) -f $(CHK_F) \
	  $(wildcard dv/unit/$*/*.sv dv/unit/$*/*.c dv/unit/$*/*.cpp) \
	  $(if $(wildcard dv/unit/$*/extra.f),-f dv/unit/$*/extra.f) \
	  --top-module tb_$* -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "built $@ in $$((SECONDS - start)) s"

# The top level leaves make's job server and compiles with TOP_JOBS of its
# own. Under the server it would get only the slots that the unit builds,
# the proofs and the mutant copies leave, and it is the longest build.
$(BUILD)/top/Vtb: $(shell cat $(RTL_F) $(CHK_F)) $(wildcard dv/tb/* dv/tests/* dv/model/*)
	mkdir -p $(@D)
	start=$$SECONDS; \
	MAKEFLAGS= $(VERILATOR) $(VFLAGS) --build-jobs $(TOP_JOBS) -f $(RTL_F) -f $(CHK_F) -f $(TB_F) $(wildcard dv/model/*.c) \
	  --top-module grm_tb_top -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "built $@ in $$((SECONDS - start)) s"

UNITS     := $(patsubst dv/unit/%/,%,$(sort $(dir $(wildcard dv/unit/*/tb_*.sv))))
TOP_TESTS := $(shell grep -v '^\s*\#' dv/tests/top_tests.txt 2>/dev/null)

unit: $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/Vtb)

top: $(BUILD)/top/Vtb

# The top-level build is the longest, so it is started first
test: top unit
	scripts/run_tests.sh $(BUILD) $(SEED) "$(UNITS)" "$(TOP_TESTS)"

# ============================================================================
# Coverage: merge and check the data written by make test
# ============================================================================
coverage: test
	scripts/coverage.py $(BUILD)

# Units whose own tests pass take part in the mutant run
MUTANT_UNITS ?= bcst cfg conn hdr ibuf rxp secded stat tmo txp xsch

mutants:
	$(BACKGROUND) scripts/mutant_run.sh $(BUILD) $(MUTANT_UNITS)

latency: top
	$(BUILD)/top/Vtb +test=latency +seed=$(SEED) $(RAND_INIT) | grep -E '^LATENCY|TEST PASSED'

# ============================================================================
# Performance figures, each a long run outside make test
# ============================================================================
# A missed target fails the target after its figures are printed. The
# throughput, isolation and packet-size runs take open-loop sources, and
# PERF_ARGS can shorten them (+window=N, +warmup=N, +load=PERCENT).
FIGURE_LINES := '^(RATE|THROUGHPUT|ISOLATION|MIN_PACKET|BREAKDOWN)|^ERROR|TEST PASSED'
PERF_ARGS    ?=

rate: top
	set -o pipefail; $(BUILD)/top/Vtb +test=rate_one_vc +seed=$(SEED) $(RAND_INIT) +check_target +max_errors=100 | grep -E $(FIGURE_LINES)

throughput: top
	set -o pipefail; $(BUILD)/top/Vtb +test=throughput +seed=$(SEED) $(RAND_INIT) +max_cycles=4000000 $(PERF_ARGS) | grep -E $(FIGURE_LINES)

isolation: top
	set -o pipefail; $(BUILD)/top/Vtb +test=isolation +seed=$(SEED) $(RAND_INIT) +max_cycles=4000000 $(PERF_ARGS) | grep -E $(FIGURE_LINES)

min_packet: top
	set -o pipefail; $(BUILD)/top/Vtb +test=min_packet +seed=$(SEED) $(RAND_INIT) +max_cycles=4000000 $(PERF_ARGS) | grep -E $(FIGURE_LINES)

# Release of a stalled wormhole past its timeout, source and sink stalls
release: top
	set -o pipefail; $(BUILD)/top/Vtb +test=release +seed=$(SEED) $(RAND_INIT) | grep -E '^RELEASE|^ERROR|TEST PASSED'

clean:
	rm -rf $(BUILD)

# ============================================================================
# Synthesis and corner timing (outside CI)
# ============================================================================
# The large units are synthesized in flow runs of their own, two at a time,
# and the top run leaves them as black boxes. OpenROAD links all the
# netlists, so the paths between units are timed, once as synthesized and
# once after its own buffering. SYN_TOP can name one unit instead, and
# synth_timing times the netlists already in SYN_WORK without synthesis.
# SYN_SIZES can give reduced sizes, such as those of PNR_SIZES.
#
# The flow's Makefile writes some of its files as side effects of other
# steps and has no rules for them, so it must run serially. Every call gives
# it -j1, which takes it off the job server of a parallel make here.
FLOW_MAKE  = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile
SYN_TOP   ?= grm_top
SYN_WORK  ?= $(TMPDIR)/grm_syn
SYN_JOBS  ?= 2
SYN_SPLIT := grm_conn grm_xsch grm_cfg grm_tmo grm_hdr grm_stat grm_bcst grm_xbar
SYN_PARTS := $(if $(filter grm_top,$(SYN_TOP)),$(SYN_SPLIT) grm_top,$(SYN_TOP))
SYN_SIZES ?=
SYN_FLOW   = $(FLOW_MAKE) -C $(SYN_WORK) WORK_HOME=$(SYN_WORK) \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(1) \
             $(if $(SYN_SIZES),VERILOG_DEFINES="-DGRM_SRAM_MACROS $(SYN_SIZES)")
SYN_NETLIST = $(SYN_WORK)/results/ihp-sg13g2/$(1)/base/1_2_yosys.v

.PHONY: synth synth_timing $(SYN_PARTS:%=synth_%)
synth:
	mkdir -p $(SYN_WORK)
	$(MAKE) -j$(SYN_JOBS) $(SYN_PARTS:%=synth_%)
	$(MAKE) synth_timing

synth_timing:
	rm -f $(SYN_WORK)/reports/ihp-sg13g2/$(SYN_TOP)/base/sta_*
	SYN_NETLISTS="$(foreach part,$(SYN_PARTS),$(call SYN_NETLIST,$(part)))" \
	  $(call SYN_FLOW,$(SYN_TOP)) run OPENROAD_EXE=$$(command -v openroad) \
	  NUM_CORES=$(SYN_JOBS) RUN_SCRIPT=$(CURDIR)/scripts/sta.tcl RUN_LOG_NAME_STEM=1_3_sta
	scripts/synth_report.sh $(SYN_WORK) $(SYN_TOP) $(SYN_PARTS)

$(SYN_PARTS:%=synth_%): synth_%:
	$(if $(filter grm_top,$*),SYN_SPLIT="$(SYN_SPLIT)") $(call SYN_FLOW,$*) $(call SYN_NETLIST,$*)

# ============================================================================
# Layout (outside CI)
# ============================================================================
# The block is laid out unit by unit from syn/config.mk and the same
# constraints. Each unit runs the whole flow in PNR_WORK, and its reports
# are checked for unrouted nets, router DRC violations and slack at both
# corners. PNR_UNITS can name fewer units. The units of PNR_REDUCED are laid
# out at the reduced sizes of PNR_SIZES, because at full size each is far
# past the cells that route in a few hours.
PNR_UNITS   ?= grm_rst_sync grm_rxp grm_ibuf grm_hdr grm_tmo grm_conn grm_xsch \
               grm_xbar grm_txp grm_bcst grm_stat grm_cfg
PNR_REDUCED ?= grm_conn grm_xsch grm_cfg grm_hdr
PNR_SIZES   := -DGRM_NUM_PORTS=4 -DGRM_NUM_VCS=4 -DGRM_NUM_VNS=16
PNR_WORK    ?= $(TMPDIR)/grm_pnr
PNR_JOBS    ?= 2
PNR_RUNS    ?= 1

# Every unit is laid out even when one before it fails, and make pnr fails
# if any of them did. PNR_RUNS units run at once.
.PHONY: pnr $(PNR_UNITS:%=pnr_%)
pnr:
	$(MAKE) -k -j$(PNR_RUNS) $(PNR_UNITS:%=pnr_%)

$(PNR_UNITS:%=pnr_%): pnr_%:
	mkdir -p $(PNR_WORK)
	$(FLOW_MAKE) -C $(PNR_WORK) WORK_HOME=$(PNR_WORK) \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$* NUM_CORES=$(PNR_JOBS) \
	  $(if $(filter $*,$(PNR_REDUCED)),VERILOG_DEFINES="-DGRM_SRAM_MACROS $(PNR_SIZES)") finish
	scripts/pnr_report.sh $(PNR_WORK) $*

# ============================================================================
# Gate-level checks of the input buffer (outside CI)
# ============================================================================
# The netlist of grm_ibuf from the synthesis flow runs the unit test in
# Verilator and the reset test in Icarus, both with the kit's cell and SRAM
# models. The Icarus run starts every register at X. Verilator does not
# drive the delayed copies of the timing checks in the cell models, so a
# copy of the models in GATE_WORK assigns them as Icarus does.
# Verilator also updates the state of a sequential primitive at once, so a
# flop can load the value that the flop before it took at the same edge.
# The copy therefore passes each flop's state to its outputs through a
# nonblocking assignment, and the build stops if no flop was changed.
GATE_WORK    ?= $(TMPDIR)/grm_gates
GATE_NETLIST  = $(call SYN_NETLIST,grm_ibuf)
CELL_VERILOG := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
SRAM_VERILOG := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
DELAYED_COPIES := 'if (/^\s*wire (delayed_\w+(?:, delayed_\w+)*);/) { $$_ .= join("", map { (my $$p = $$_) =~ s/^delayed_//; "\tassign $$_ = $$p;\n" } split(/,\s*/, $$1)); }'
FLOP_UPDATE := 's/^(\s*)(ihp_dff\w*) \(int_fwire_IQ,/$$1$$2 (int_fwire_IQ_udp,/ and $$_ = "$${1}wire int_fwire_IQ_udp;\n$${1}reg int_fwire_IQ_q;\n$${1}always \@(int_fwire_IQ_udp) int_fwire_IQ_q <= int_fwire_IQ_udp;\n$${1}assign int_fwire_IQ = int_fwire_IQ_q;\n" . $$_'
GATE_SRAMS   := $(addprefix $(SRAM_VERILOG)/,RM_IHPSG13_1P_256x64_c2_bm_bist.v \
                  RM_IHPSG13_1P_256x16_c2_bm_bist.v RM_IHPSG13_2P_512x32_c2_bm_bist.v \
                  RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                  RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v)

.PHONY: gates gates_netlist gates_test gates_reset
gates: gates_test gates_reset

gates_netlist:
	$(MAKE) SYN_TOP=grm_ibuf synth_grm_ibuf

gates_test: gates_netlist
	mkdir -p $(GATE_WORK)
	perl -pe $(DELAYED_COPIES) -e $(FLOP_UPDATE) $(CELL_VERILOG)/sg13g2_stdcell.v > $(GATE_WORK)/sg13g2_stdcell.v
	grep -q 'int_fwire_IQ_q <=' $(GATE_WORK)/sg13g2_stdcell.v
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	  --x-assign unique --x-initial unique --output-split 20000 --output-groups 0 \
	  --build-jobs $(JOBS) -MAKEFLAGS "OBJCACHE=$(OBJCACHE)" +define+GRM_GATES +define+FUNCTIONAL \
	  rtl/grm_pkg.sv rtl/grm_secded_enc.sv $(GATE_NETLIST) $(CELL_VERILOG)/sg13g2_udp.v \
	  $(GATE_WORK)/sg13g2_stdcell.v $(GATE_SRAMS) dv/gates/grm_ibuf_gates.sv dv/unit/ibuf/tb_ibuf.sv \
	  --top-module tb_ibuf -Mdir $(GATE_WORK)/test -o Vtb > $(GATE_WORK)/test_build.log 2>&1 \
	  || { tail -40 $(GATE_WORK)/test_build.log; exit 1; }
	set -o pipefail; $(GATE_WORK)/test/Vtb +seed=$(SEED) $(RAND_INIT) | tee $(GATE_WORK)/test.log | tail -3
	grep -q '^TEST PASSED' $(GATE_WORK)/test.log

gates_reset: gates_netlist
	mkdir -p $(GATE_WORK)
	iverilog -g2012 -DFUNCTIONAL -s tb_ibuf_reset -o $(GATE_WORK)/reset.vvp \
	  rtl/grm_pkg.sv $(GATE_NETLIST) $(CELL_VERILOG)/sg13g2_udp.v $(CELL_VERILOG)/sg13g2_stdcell.v \
	  $(GATE_SRAMS) dv/gates/tb_ibuf_reset.sv > $(GATE_WORK)/reset_build.log 2>&1 \
	  || { tail -40 $(GATE_WORK)/reset_build.log; exit 1; }
	set -o pipefail; vvp -n $(GATE_WORK)/reset.vvp | tee $(GATE_WORK)/reset.log | tail -3
	grep -q '^TEST PASSED' $(GATE_WORK)/reset.log
