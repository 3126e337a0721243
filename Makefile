# ============================================================================
# Makefile : lint, test and elaboration of Grommet-RSW
# ============================================================================

SHELL     := /bin/bash
BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
SEED      ?= 1

export TMPDIR := /tmp

# ccache, where present, lets mutant and test rebuilds reuse unchanged objects
OBJCACHE         ?= $(shell command -v ccache 2> /dev/null)
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

RTL_F := rtl/grm.f
CHK_F := rtl/grm_chk.f
TB_F  := dv/tb/tb.f

# The generated C++ of the whole switch is large, so it is split finely and
# compiled with light optimization to keep the build short
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique --build-jobs $(JOBS) \
          --output-split 20000 --output-split-cfuncs 1000 \
          -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(OBJCACHE)"

.PHONY: all lint test elab unit top latency rate throughput isolation min_packet release mutants formal clean

all: lint test elab

# ============================================================================
# Lint
# ============================================================================
# Verilator lints the shipped build, slang also the build with the checkers
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module grm_top
	slang -q -f $(RTL_F) --top grm_top
	slang -q -f $(RTL_F) -f $(CHK_F) --top grm_top

# ============================================================================
# Elaboration: no latch, loop, undriven or multiply driven net
# ============================================================================
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl

# ============================================================================
# Formal proofs at three ports and two VCs, one task at a time
# ============================================================================
FORMAL_TASKS := dv/formal/grm_fv_secded.sby:prove dv/formal/grm_fv_xbar.sby:prove \
                dv/formal/grm_fv.sby:cover dv/formal/grm_fv.sby:data \
                dv/formal/grm_fv.sby:count dv/formal/grm_fv.sby:latency

formal:
	scripts/run_formal.sh $(abspath $(BUILD))/formal $(FORMAL_TASKS)

# ============================================================================
# Simulation
# ============================================================================
$(BUILD)/unit/%/Vtb: $(shell cat $(RTL_F) $(CHK_F)) $(wildcard dv/unit/*/* dv/formal/*.sv)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -f $(RTL_F) -f $(CHK_F) \
	  $(wildcard dv/unit/$*/*.sv dv/unit/$*/*.c dv/unit/$*/*.cpp) \
	  $(if $(wildcard dv/unit/$*/extra.f),-f dv/unit/$*/extra.f) \
	  --top-module tb_$* -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)

$(BUILD)/top/Vtb: $(shell cat $(RTL_F) $(CHK_F)) $(wildcard dv/tb/* dv/tests/* dv/model/*)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -f $(RTL_F) -f $(CHK_F) -f $(TB_F) $(wildcard dv/model/*.c) \
	  --top-module grm_tb_top -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)

UNITS     := $(patsubst dv/unit/%/,%,$(sort $(dir $(wildcard dv/unit/*/tb_*.sv))))
TOP_TESTS := $(shell grep -v '^\s*\#' dv/tests/top_tests.txt 2>/dev/null)

unit: $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/Vtb)

top: $(BUILD)/top/Vtb

test: unit top
	scripts/run_tests.sh $(BUILD) $(SEED) "$(UNITS)" "$(TOP_TESTS)"

# Units whose own tests pass take part in the mutant run
MUTANT_UNITS ?= bcst cfg conn hdr ibuf rxp secded stat tmo txp

mutants:
	scripts/mutant_run.sh $(BUILD) $(MUTANT_UNITS)

latency: top
	$(BUILD)/top/Vtb +test=latency +seed=$(SEED) | grep -E '^LATENCY|TEST PASSED'

# ============================================================================
# Performance figures, each a long run outside make test
# ============================================================================
# A missed target fails the target after its figures are printed
FIGURE_LINES := '^(RATE|THROUGHPUT|ISOLATION|MIN_PACKET)|^ERROR|TEST PASSED'

rate: top
	set -o pipefail; $(BUILD)/top/Vtb +test=rate_one_vc +seed=$(SEED) +max_errors=100 | grep -E $(FIGURE_LINES)

throughput: top
	set -o pipefail; $(BUILD)/top/Vtb +test=throughput +seed=$(SEED) +max_cycles=4000000 | grep -E $(FIGURE_LINES)

isolation: top
	set -o pipefail; $(BUILD)/top/Vtb +test=isolation +seed=$(SEED) +max_cycles=4000000 | grep -E $(FIGURE_LINES)

min_packet: top
	set -o pipefail; $(BUILD)/top/Vtb +test=min_packet +seed=$(SEED) +max_cycles=4000000 | grep -E $(FIGURE_LINES)

# Release of a stalled wormhole past its timeout, source and sink stalls
release: top
	set -o pipefail; $(BUILD)/top/Vtb +test=release +seed=$(SEED) | grep -E '^RELEASE|^ERROR|TEST PASSED'

clean:
	rm -rf $(BUILD)

# ============================================================================
# Synthesis and corner timing (outside CI)
# ============================================================================
SYN_WORK ?= $(TMPDIR)/grm_syn
SRAM_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
STD_LIB  := $(FLOW_HOME)/platforms/ihp-sg13g2/lib
SRAMS    := RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_256x16_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist \
            RM_IHPSG13_2P_512x32_c2_bm_bist

.PHONY: synth
synth:
	mkdir -p $(SYN_WORK)
	cd $(SYN_WORK) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk synth
	NETLIST=$$(ls $(SYN_WORK)/results/ihp-sg13g2/grm_top/base/1_synth.v) SDC=syn/constraint.sdc CORNER=slow \
	  LIBS="$(STD_LIB)/sg13g2_stdcell_slow_1p08V_125C.lib $(foreach m,$(SRAMS),$(SRAM_LIB)/$(m)_slow_1p08V_125C.lib)" \
	  REPORT=$(SYN_WORK)/sta_slow.txt openroad -exit -no_init scripts/sta.tcl
	NETLIST=$$(ls $(SYN_WORK)/results/ihp-sg13g2/grm_top/base/1_synth.v) SDC=syn/constraint.sdc CORNER=fast \
	  LIBS="$(STD_LIB)/sg13g2_stdcell_fast_1p32V_m40C.lib $(foreach m,$(SRAMS),$(SRAM_LIB)/$(m)_fast_1p32V_m55C.lib)" \
	  REPORT=$(SYN_WORK)/sta_fast.txt openroad -exit -no_init scripts/sta.tcl
	scripts/synth_report.sh $(SYN_WORK)
