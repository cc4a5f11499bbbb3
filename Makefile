# Arbor-DDRC build: lint, test, elab, formal (CI); regress, coverage, mutants; synth and pnr
# (release).
# Every target works from a clean clone; build products go to build/.

SHELL       := /bin/bash
BUILD       ?= build
CONFIGS     := server_rdimm automotive_x8 server_ddr5
TOP_server_rdimm   := ard_ddrc_server_rdimm
TOP_automotive_x8  := ard_ddrc_automotive_x8
TOP_server_ddr5    := ard_ddrc_server_ddr5
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
VERIBLE_FMT ?= verible-verilog-format
PYTHON      ?= python3
JOBS        ?= $(shell nproc)

RTL_SV      := $(shell grep -v '^//' rtl/ard_rtl.f)
SV_SOURCES  := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

VERILATOR_SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal \
                       --x-assign unique --x-initial unique \
                       -CFLAGS "-O1 -std=c++17" --output-split 20000

.PHONY: all lint lint-verilator lint-slang lint-format lint-sw elab test regress vectors vectors-check \
        synth pnr \
        xcheck gls \
        coverage formal mutants clean help

all: lint test elab

help:
	@echo "make lint   - Verilator -Wall and slang on each configuration, Verible format check, C99 check of sw/"
	@echo "make test   - the CI tier of the unit and top-level tests, closing 'N passed, N failed'"
	@echo "make regress - every test and seed of the lists, then make coverage (outside CI)"
	@echo "make elab   - Yosys read_slang on each configuration: no latch, loop, undriven, multi-driven"
	@echo "make coverage - line and branch coverage of rtl/ from the test run (>= 90 %), cover points"
	@echo "make formal - SymbiYosys proofs of dv/formal/*.sby (common cells and control blocks)"
	@echo "make mutants - the 30 planted faults of dv/mutants/mutants.txt against their tests"
	@echo "make vectors- regenerate the codec vectors (DDR4, DDR5) in dv/tests/cases with galois"
	@echo "make synth  - unit-by-unit synthesis and timing of server-rdimm on ASAP7 (release check)"
	@echo "make pnr UNIT=<module> - OpenROAD flow of one automotive-x8 unit (release check)"
	@echo "make xcheck [UNIT=<module>] - automotive-x8 netlist from X in Icarus: control outputs"
	@echo "             known after reset (top level, or the unit's routed netlist)"
	@echo "make gls    - smoke and an ECC test on the synthesized automotive-x8 netlist (ASAP7 cells)"

# --------------------------------------------------------------------------------------------
# lint
# --------------------------------------------------------------------------------------------
# The parts are independent and run side by side (up to JOBS at once; -k: every part runs
# even after a failure, and lint fails if any does); --output-sync keeps each part's messages
# together.
LINT_PARTS := $(foreach c,$(CONFIGS),lint-verilator-$(c) lint-slang-$(c)) lint-format lint-sw

lint:
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(LINT_PARTS)

lint-verilator: $(foreach c,$(CONFIGS),lint-verilator-$(c))

lint-slang: $(foreach c,$(CONFIGS),lint-slang-$(c))

lint-verilator-%:
	@echo "lint: verilator -Wall $*"
	@$(VERILATOR) --lint-only -Wall lint/verilator_waivers.vlt -f rtl/ard_$*.f --top-module $(TOP_$*)

lint-slang-%:
	@echo "lint: slang $*"
	@$(SLANG) -q --error-limit=50 -f rtl/ard_$*.f --top $(TOP_$*)

# --verify checks only: with --inplace it takes several files and still changes none.
lint-format:
	@echo "lint: verible format check"
	@$(VERIBLE_FMT) --flagfile=lint/verible_format.flags --inplace --verify $(SV_SOURCES)

# The register header and driver compile as C99 without a warning.
SW_CC       ?= gcc
lint-sw:
	@echo "lint: $(SW_CC) -std=c99 -Wall -Wextra -pedantic -Werror sw/"
	@set -e; for f in sw/ard_driver.c sw/ard_io.c; do \
	  $(SW_CC) -std=c99 -Wall -Wextra -pedantic -Werror -fsyntax-only $$f; done

# --------------------------------------------------------------------------------------------
# elab
# --------------------------------------------------------------------------------------------
elab:
	@set -e; mkdir -p $(BUILD)/elab; $(foreach c,$(CONFIGS), \
	  echo "elab: yosys $(c)"; \
	  TOP=$(TOP_$(c)) FLIST=rtl/ard_$(c).f \
	    $(YOSYS) -q -l $(BUILD)/elab/$(c).log -c syn/elab.tcl;)

# --------------------------------------------------------------------------------------------
# test
# --------------------------------------------------------------------------------------------
# The codec vectors are regenerated with the galois package and compared with the committed
# ones first: the codec tests compare the RTL and the C++ model with those files.
# TEST_ARGS: extra options of dv/run_tests.py (e.g. --coverage, which builds the tests with line
# and branch coverage; make coverage does that in its own build folder).
# make test runs the CI tier of the test lists (dv/tests/top_tests.txt and dv/unit/*/seeds:
# every line but those tagged @regress, with the @ci plusargs that shorten repeating runs);
# make regress runs every line as listed, then make coverage, outside the per-landing CI
# (doc/testplan.rst, "CI and regression").
TEST_ARGS   ?=

test: vectors-check
	@$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --tier ci $(TEST_ARGS)

regress: vectors-check
	@rc=0; $(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --tier full $(TEST_ARGS) \
	  || rc=1; $(MAKE) --no-print-directory coverage || rc=1; exit $$rc

vectors:
	$(PYTHON) dv/model/gen_rs_vectors.py --out dv/tests/cases
	$(PYTHON) dv/model/gen_dec_vectors.py --out dv/tests/cases
	$(PYTHON) dv/model/gen_ddr5_vectors.py --out dv/tests/cases

vectors-check:
	@echo "test: regenerate the RS codec vectors with galois and compare"
	@mkdir -p $(BUILD)/vectors
	@$(PYTHON) dv/model/gen_rs_vectors.py --out $(BUILD)/vectors
	@diff -u dv/tests/cases/rs_server_rdimm.txt $(BUILD)/vectors/rs_server_rdimm.txt
	@diff -u dv/tests/cases/rs_automotive_x8.txt $(BUILD)/vectors/rs_automotive_x8.txt
	@echo "test: regenerate the decoder vectors with galois and compare"
	@$(PYTHON) dv/model/gen_dec_vectors.py --out $(BUILD)/vectors
	@diff -u dv/tests/cases/dec_server_rdimm.txt $(BUILD)/vectors/dec_server_rdimm.txt
	@diff -u dv/tests/cases/dec_automotive_x8.txt $(BUILD)/vectors/dec_automotive_x8.txt
	@echo "test: regenerate the DDR5 codeword vectors with galois and compare"
	@$(PYTHON) dv/model/gen_ddr5_vectors.py --out $(BUILD)/vectors
	@diff -u dv/tests/cases/ddr5_cw.txt $(BUILD)/vectors/ddr5_cw.txt

# --------------------------------------------------------------------------------------------
# coverage, formal, mutants
# --------------------------------------------------------------------------------------------
# Coverage: the whole suite built with line and branch coverage in its own folder (a coverage
# build takes several times as long as a test build: doc/testplan.rst, "Coverage"), then the
# merge and the 90 % check.
COV_BUILD   := $(BUILD)/cov

coverage: vectors-check
	@$(PYTHON) dv/run_tests.py --build $(COV_BUILD) --jobs $(JOBS) --tier full --coverage || true
	@$(PYTHON) dv/cov/coverage_report.py --build $(COV_BUILD)

# Every task of every .sby must end PASS (a failed or undecided proof fails the target, after
# the other proofs have run). The .sby files name their sources relative to dv/formal.
FORMAL_SBY := $(sort $(wildcard dv/formal/*.sby))

formal:
	@mkdir -p $(BUILD)/formal; fail=0; $(foreach f,$(FORMAL_SBY), \
	  echo "formal: sby $(f)"; \
	  (cd dv/formal && sby -f -j $(JOBS) \
	    --prefix $(CURDIR)/$(BUILD)/formal/$(basename $(notdir $(f))) $(notdir $(f))) \
	    > $(BUILD)/formal/$(basename $(notdir $(f))).log || \
	    { tail -n 20 $(BUILD)/formal/$(basename $(notdir $(f))).log; fail=1; }; \
	  grep -E 'DONE' $(BUILD)/formal/$(basename $(notdir $(f))).log;) \
	exit $$fail

mutants:
	@$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS)

# --------------------------------------------------------------------------------------------
# synth and pnr (release checks, outside the per-landing CI; need the OpenROAD flow in FLOW_HOME)
# --------------------------------------------------------------------------------------------
# Every unit instantiated in rtl/top/ard_ddrc.sv (ports, arbiter, registers, error log, DFI
# sequencer, supervisor) and in its channel module rtl/top/ard_channel.sv (queues, refresh
# manager, scheduler, timing engine, monitor, DFI command stage, write path, read return path,
# scrub unit), a repeated unit once; the channel module itself is wiring only and too large to
# synthesize flat. Units inside another (ard_port_wdog in ard_port, ard_ecc_syn and ard_ecc_dec
# in ard_rdret, ard_ecc_enc in ard_wrpath) are synthesized and timed as part of it; the reset
# synchronizers (common cells of the top level) only in the top-level run. SYNTH_JOBS units are
# synthesized side by side (each unit's console output is printed when it ends). ard_port_regs (the
# secure-region and exclusive-access registers of the top level) is not in the list.
SYNTH_UNITS := ard_regs ard_port ard_arb ard_rdq ard_wrq ard_refresh ard_sched ard_timing \
               ard_cim ard_dfi_cmd ard_wrpath ard_rdret ard_errlog ard_scrub ard_dfi_seq \
               ard_safety
SYNTH_TIMEOUT ?= 3600
SYNTH_JOBS ?= 1
SYNTH_RESULTS := build/synth/worktree/server_rdimm

# server-rdimm, unit by unit (the whole configuration is past 700,000 cells), the working tree,
# the RAM macros in place (ARD_MAKE_ARGS is cleared: no memory mock). Fails on a unit whose
# synthesis does not complete within SYNTH_TIMEOUT seconds or that has a negative setup or hold
# slack; ends with a table of unit, cells, worst setup and hold slack (ps) and status.
synth:
	@mkdir -p $(SYNTH_RESULTS); fail=0; printf '%s\n' $(SYNTH_UNITS) | \
	  xargs -P $(SYNTH_JOBS) -I{} sh -c 'echo "synth: {} server_rdimm"; \
	    ARD_SNAPSHOT=. ARD_MAKE_ARGS= ARD_TIMEOUT=$(SYNTH_TIMEOUT) \
	      syn/run_unit.sh {} server_rdimm > $(SYNTH_RESULTS)/{}.out 2>&1; \
	    rc=$$?; cat $(SYNTH_RESULTS)/{}.out; exit $$rc' || fail=1; \
	printf '\n%-12s %9s %10s %10s  %s\n' unit cells setup hold status; \
	for u in $(SYNTH_UNITS); do f=$(SYNTH_RESULTS)/$$u/summary.txt; \
	  if [ -f $$f ]; then read -r n c s h st < $$f; else c=- s=- h=- st=not-complete; fi; \
	  printf '%-12s %9s %10s %10s  %s\n' $$u "$$c" "$$s" "$$h" "$$st"; \
	done; exit $$fail

# automotive-x8 is past 40,000 cells: one unit at a time, UNIT=<module> (ARD_UTIL=<percent>
# for a unit whose ports need a larger die than the default utilization gives). The flow runs
# under nice with PNR_CORES OpenROAD threads (the flow's NUM_CORES; the host is shared), then
# syn/pnr_check.sh reads the routed result: fails unless every net is routed, no DRC violation
# is left and the worst setup and hold slack are non-negative at the WC and BC corners.
PNR_CORES ?= 2
PNR_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$(UNIT) \
           ARD_CONFIG=automotive_x8 ARD_UNIT=$(UNIT) NUM_CORES=$(PNR_CORES)
pnr:
	@test -n "$(UNIT)" || { echo "pnr: UNIT=<module> is required"; exit 1; }
	nice $(MAKE) -C $(FLOW_HOME) $(PNR_ARGS)
	syn/pnr_check.sh $(PNR_ARGS)

# Start-from-X check in Icarus Verilog with the platform's ASAP7 cell models (read where they
# lie): the bench holds every reset with the clocks running, releases it and checks that every
# control output is known. Without UNIT: the automotive-x8 top level (dv/xcheck/tb_xcheck.sv),
# synthesized from the working tree by syn/run_unit.sh (its timing verdict is not part of this
# check). UNIT=<module>: the routed netlist of make pnr UNIT=<module> with
# dv/xcheck/tb_xcheck_<module>.sv. XCHECK_NETLIST names another netlist. A second run without
# reset (+XCHECK_NO_RESET) must find unknown control outputs: it shows that the check can fail.
XCHECK_DIR     = $(BUILD)/xcheck$(if $(UNIT),_$(UNIT))
XCHECK_TB      = $(if $(UNIT),tb_xcheck_$(UNIT),tb_xcheck)
XCHECK_SYN     := $(BUILD)/synth/worktree/automotive_x8/top
XCHECK_NETLIST ?=
XCHECK_CYCLES  ?= 2000
ASAP7_CELL_MODELS = $(foreach l,AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 \
                      SEQ_RVT_TT_220101 SIMPLE_RVT_TT_201020, \
                      $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_$(l).v)
# The RAM macros that a netlist instantiates (the read return path's holding FIFO is one at
# automotive-x8 too) are simulated by their models in rtl/common/macros.
RAM_MACRO_MODELS = $(sort $(wildcard rtl/common/macros/*.sv))
xcheck:
	@mkdir -p $(XCHECK_DIR)
	@test -f dv/xcheck/$(XCHECK_TB).sv || \
	  { echo "xcheck: no bench dv/xcheck/$(XCHECK_TB).sv"; exit 1; }
	@netlist="$(XCHECK_NETLIST)"; \
	if [ -z "$$netlist" ] && [ -n "$(UNIT)" ]; then \
	  netlist=$(BUILD)/pnr/$(UNIT)/results/asap7/ard_automotive_x8_$(UNIT)/base/6_final.v; \
	elif [ -z "$$netlist" ]; then \
	  netlist=$(XCHECK_SYN)/results/asap7/ard_automotive_x8/base/1_2_yosys.v; \
	  rm -f "$$netlist"; \
	  ARD_SNAPSHOT=. ARD_MAKE_ARGS= syn/run_unit.sh top automotive_x8 || true; \
	fi; \
	test -s "$$netlist" || { echo "xcheck: no netlist $$netlist"; exit 1; }; \
	echo "xcheck: netlist $$netlist"; \
	iverilog -g2012 -I dv/xcheck -o $(XCHECK_DIR)/$(XCHECK_TB).vvp -s $(XCHECK_TB) \
	  $(ASAP7_CELL_MODELS) $(RAM_MACRO_MODELS) "$$netlist" dv/xcheck/$(XCHECK_TB).sv \
	  > $(XCHECK_DIR)/compile.log 2>&1 || \
	  { tail -20 $(XCHECK_DIR)/compile.log; exit 1; }
	@! grep -i -E 'port .*(expects|bits)|error' $(XCHECK_DIR)/compile.log || \
	  { echo "xcheck: port width mismatch or error in compile.log"; exit 1; }
	vvp -n $(XCHECK_DIR)/$(XCHECK_TB).vvp +CYCLES=$(XCHECK_CYCLES) > $(XCHECK_DIR)/reset.log 2>&1; \
	  grep -E '^(XCHECK|TEST)' $(XCHECK_DIR)/reset.log
	vvp -n $(XCHECK_DIR)/$(XCHECK_TB).vvp +CYCLES=200 +XCHECK_NO_RESET \
	  > $(XCHECK_DIR)/no_reset.log 2>&1; grep -E '^TEST' $(XCHECK_DIR)/no_reset.log
	@grep -q '^TEST PASSED' $(XCHECK_DIR)/reset.log && \
	  ! grep -q '^TEST FAILED' $(XCHECK_DIR)/reset.log || \
	  { echo "xcheck: FAILED (control outputs unknown after reset)"; exit 1; }
	@grep -q '^TEST FAILED: .* control outputs unknown' $(XCHECK_DIR)/no_reset.log || \
	  { echo "xcheck: FAILED (the run without reset found no unknown output)"; exit 1; }
	@echo "xcheck: passed (control outputs known after reset; the run without reset fails)"

# Gate-level test: the top-level testbench (dv/tb/tb_top.sv with ARD_GLS, which leaves out the
# internal probes of the performance monitor) on the synthesized automotive-x8 top level with
# the ASAP7 cell models, in Verilator (Icarus cannot compile the testbench: its reference model
# is called over DPI-C). GLS_NETLIST: the netlist (default: the one make xcheck synthesizes from
# the working tree); a missing netlist fails. GLS_TESTS run with seed 1, each within
# GLS_TIMEOUT seconds; a test passes as in dv/run_tests.py (a 'TEST PASSED' line, no 'TEST
# FAILED' or '%Error' line, exit status 0). Run it in a sim slot: the build is a large one.
# GLS_OPT: C++ optimization of the build. The netlist gives about 1 kB of C++ per cell (several
# hundred MB at automotive-x8), which the compiler takes about 3 times longer to build at -O1
# than at -O0, while the two tests run only some thousand controller cycles.
# -fno-inline: Verilator's module inlining, deciding for each cell instance, counts the
# instances of the cell's module each time, which is quadratic in the count of a cell type
# (tens of thousands of flops and AO21 cells at automotive-x8): the build of 2026-12-20 sat
# there for over ten minutes, an earlier one for over an hour. The cells stay modules.
GLS_OPT     ?= -O0
GLS_DIR      = $(BUILD)/gls
GLS_NETLIST ?= $(XCHECK_SYN)/results/asap7/ard_automotive_x8/base/1_2_yosys.v
GLS_TESTS   ?= smoke rd_fault
GLS_TIMEOUT ?= 7200
GLS_JOBS    ?= 2
gls:
	@test -s "$(GLS_NETLIST)" || { echo "gls: no netlist $(GLS_NETLIST)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@echo "gls: netlist $(GLS_NETLIST)"
	@grep -v -E '^rtl/top/ard_ddrc_(server_rdimm|automotive_x8)\.sv' dv/tb/files.f \
	  > $(GLS_DIR)/tb_files.f
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique -fno-inline \
	  -CFLAGS "$(GLS_OPT) -std=c++17" --Mdir $(GLS_DIR)/obj \
	  --top-module tb_top -o tb_top -j $(GLS_JOBS) -Idv \
	  +define+ARD_CFG_AUTOMOTIVE_X8 +define+ARD_GLS -f rtl/ard_rtl.f $(ASAP7_CELL_MODELS) \
	  "$(GLS_NETLIST)" -f $(GLS_DIR)/tb_files.f > $(GLS_DIR)/build.log 2>&1 || \
	  { tail -30 $(GLS_DIR)/build.log; echo "gls: build failed"; exit 1; }
	@fail=0; for t in $(GLS_TESTS); do log=$(GLS_DIR)/$$t.log; \
	  timeout $(GLS_TIMEOUT) $(GLS_DIR)/obj/tb_top +TEST=$$t +SEED=1 +verilator+seed+1 \
	    +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log && \
	    ! grep -q -E '^(TEST FAILED|%Error)' $$log; then echo "gls: $$t passed"; \
	  else echo "gls: $$t FAILED (exit $$rc, $$log)"; fail=1; fi; \
	done; exit $$fail

clean:
	rm -rf $(BUILD)
