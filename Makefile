# Flint-DDRC build frame: every target calls the standard tools; see README.md.
#   make lint      Verilator -Wall and slang on each configuration, Verible format check
#   make test      top-level suite and the write buffer's unit tests, both configurations
#   make elab      Yosys reads the design: no latch, loop, undriven or multiply driven net
#   make bench     performance measurements, both configurations, one table
#   make test-long the tests too long for make test (dv/run.py LONG), not run by .ci/run
#   make synth     camera-soc through Yosys (slang) and OpenROAD placement, timed with
#                  placement wires on ASAP7
#   make pnr       doorbell-cam unit by unit through the OpenROAD flow to routing, sign-off
#                  timing at both corners (doc/signoff.rst)
#   make gls       doorbell-cam's synthesized netlist in Icarus with the RAM macro models
#                  (checked first): outputs known after reset from X, one write and read
#                  through the DFI
#   make formal    SymbiYosys proofs of the small control blocks
#   make coverage  line, branch, toggle and cover-point report of the last make test run
#   make mutants   the mutation table, each planted fault in a copy against its test
#   make regs      C header, IP-XACT and register tables from rtl/regs/fl_ddrc_regs.rdl
#                  (make lint checks that they match it)
SHELL      := /bin/bash
CONFIGS    ?= camera_soc doorbell_cam
PYTHON     ?= $(shell command -v python3.11 || command -v python3)
VENV       := build/venv
VPY        := $(VENV)/bin/python
BUILD      := build
RTL_F      := rtl/fl_ddrc.f
TS         := --timescale 1ns/1ps
export PATH := /usr/local/bin:$(PATH)
# Compiler cache of Verilator's C++ compile (its makefile runs $(OBJCACHE) $(CXX)), used when
# ccache is installed, with its cache under build/ (an empty HOME works). The mutation table's
# copies differ from the unmutated copy in one line and share most object files with it.
ifneq ($(shell command -v ccache),)
export OBJCACHE  ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

.PHONY: all lint lint-verilator lint-slang lint-format lint-sw lint-regs elab test bench synth \
	formal venv clean mutants pnr gls test-long
.PHONY: coverage coverage-run regs

all: lint elab test

$(VENV)/.done: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VPY) -m pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

venv: $(VENV)/.done

lint: lint-verilator lint-slang lint-format lint-sw lint-regs

# The generated register outputs (make regs) match their description and generator.
lint-regs: venv
	$(VPY) rtl/regs/fl_ddrc_regs_gen.py --check

lint-sw:
	@mkdir -p $(BUILD)/sw
	gcc -std=c99 -Wall -Wextra -Werror -pedantic -c sw/fl_ddrc.c -o $(BUILD)/sw/fl_ddrc.o

# One target per configuration, so that make -j runs the configurations side by side.
LINT_VERILATOR := $(addprefix lint-verilator-,$(CONFIGS))
LINT_SLANG     := $(addprefix lint-slang-,$(CONFIGS))
ELAB_CONFIGS   := $(addprefix elab-,$(CONFIGS))
.PHONY: $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB_CONFIGS)

lint-verilator: $(LINT_VERILATOR)

$(LINT_VERILATOR): lint-verilator-%:
	@echo "verilator lint: $*"
	@verilator --lint-only -Wall $(TS) lint/verilator.vlt -f rtl/cfg/$*.f -f $(RTL_F) \
	  --top-module fl_ddrc

lint-slang: $(LINT_SLANG)

$(LINT_SLANG): lint-slang-%:
	@echo "slang: $*"
	@slang -Weverything -Werror $(TS) --top fl_ddrc -f rtl/cfg/$*.f -f $(RTL_F) \
	  $$(cat lint/slang.waivers | grep -v '^#')

# Every RTL file of both common-cell lists and the design list (nested -f lists expanded).
# verible-verilog-format --verify passes a file it cannot parse, so the syntax is checked first.
RTL_FILES = $(shell for f in rtl/fl_ddrc.f rtl/tech/asap7/asap7.f; do \
	      awk '/^-f /{system("cat " $$2); next} {print}' $$f; done | \
	      awk '/^-f /{system("cat " $$2); next} {print}' | grep -v '^[-+/]' | sort -u)

lint-format:
	@fail=0; for f in $(RTL_FILES); do \
	  verible-verilog-syntax $$f >/dev/null 2>&1 || { echo "syntax: $$f"; fail=1; continue; }; \
	  verible-verilog-format --flagfile lint/verible.flags --verify $$f >/dev/null 2>&1 \
	    || { echo "format: $$f"; fail=1; }; \
	done; exit $$fail

# read_slang flattens the design; the one intended latch is the enable latch of the generic
# clock gate (rtl/common/fl_clk_gate.v), excluded by its source attribute.
elab: $(ELAB_CONFIGS)

$(ELAB_CONFIGS): elab-%:
	@echo "yosys elab: $*"
	@mkdir -p $(BUILD)/elab
	@yosys -q -l $(BUILD)/elab/$*.log -p "read_slang $(TS) --top fl_ddrc \
	  $$(tr '\n' ' ' < rtl/cfg/$*.f) -f $(RTL_F); \
	  hierarchy -check -top fl_ddrc; proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr %u %u a:src=*fl_clk_gate.v* %d; \
	  check -assert"

# The suite is built with Verilator line, branch, toggle and functional coverage, so one run gives
# both the test verdicts and the coverage data that make coverage reports (instrumentation
# changes no cycle). The write buffer's unit testbench runs beside the suite (its own builds in
# $(WBUF_BUILD), two simulations at a time), its output printed after the suite's; either
# failing fails the target. TEST_JOBS (default: one per core) bounds the suite's simulations.
# Each run records its simulations' seconds in $(SIM_BUILD)/sim_seconds.tsv, the table that
# dv/sim_seconds.tsv (the suite's start order) is refreshed from.
WBUF_BUILD ?= $(BUILD)/wbuf-tb
TEST_JOBS  ?=
test: venv
	@mkdir -p $(WBUF_BUILD); st=0; \
	$(VPY) dv/units/wbuf/run_wbuf.py -j 2 --build-root $(WBUF_BUILD) \
	  > $(WBUF_BUILD)/run.log 2>&1 & wbuf=$$!; \
	$(VPY) dv/run.py --configs $(CONFIGS) --coverage --build-root $(SIM_BUILD) \
	  --write-seconds $(SIM_BUILD)/sim_seconds.tsv $(if $(TEST_JOBS),-j $(TEST_JOBS)) || st=1; \
	wait $$wbuf || st=1; \
	echo "write buffer unit testbench (dv/units/wbuf/run_wbuf.py, $(WBUF_BUILD)/run.log):"; \
	cat $(WBUF_BUILD)/run.log; exit $$st

bench: venv
	$(VPY) dv/run.py --configs camera_soc doorbell_cam --bench

# Tests too long for the per-landing suite (dv/run.py LONG; not run by .ci/run).
test-long: venv
	$(VPY) dv/run.py --configs camera_soc doorbell_cam --long --build-root $(BUILD)/sim-long

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# The netlist comes from make -C syn netlist (the stock flow's synthesis of doorbell-cam). The
# gate-level macro models are checked first (dv/gls/check_macro_models.py, half a minute).
gls: venv
	$(VPY) dv/gls/check_macro_models.py --build-root $(BUILD)/gls/models
	$(MAKE) -C syn netlist
	$(VPY) dv/gls/run_gls.py --netlist $(BUILD)/syn/netlist.v

# Every task of every .sby under dv/formal, run from the repository root (the [files] paths are
# relative to it), FORMAL_JOBS tasks at a time by a second make; work folders and logs in
# $(FORMAL_BUILD). Each task prints one verdict line as it ends and leaves it in
# $(FORMAL_BUILD)/verdict/<sby name>@<task>. Any task not PASS fails, except a task of
# dv/formal/known_fail.txt, which must end in FAIL (reported as KNOWN FAIL); a task that leaves
# no verdict and a .sby whose tasks cannot be listed fail too. sby runs outside the second
# make's job server (MAKEFLAGS cleared), so that a task races its engines as it does when run
# alone (sby otherwise waits for job tokens per engine). The proof files of
# FORMAL_FIRST hold the longest tasks (about a minute): they start first, so that the run does
# not end on one of them. A task still running after FORMAL_TIMEOUT seconds is stopped and
# fails (an undecided proof).
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_KNOWN := dv/formal/known_fail.txt
FORMAL_JOBS  ?= $(shell nproc)
FORMAL_TIMEOUT ?= 1200
FORMAL_FIRST := fl_rob_alloc fl_arb fl_arb_admit
FORMAL_SBY   := $(foreach n,$(FORMAL_FIRST),$(wildcard dv/formal/*/$(n).sby)) \
	$(filter-out $(foreach n,$(FORMAL_FIRST),%/$(n).sby),$(sort $(wildcard dv/formal/*/*.sby)))
FORMAL_NAME   = $(word 1,$(subst @, ,$*))
FORMAL_TASK   = $(word 2,$(subst @, ,$*))
.PHONY: FORCE

formal:
	@rm -rf $(FORMAL_BUILD)/verdict; mkdir -p $(FORMAL_BUILD)/verdict; tasks=""; \
	[ -n "$(strip $(FORMAL_SBY))" ] || { echo "FAIL formal: no .sby file"; exit 1; }; \
	for f in $(FORMAL_SBY); do \
	  n=$$(basename $$f .sby); \
	  tl=$$(sby --dumptasks $$f) || { echo "FAIL $$n: sby --dumptasks $$f"; exit 1; }; \
	  [ -n "$$tl" ] || { echo "FAIL $$n: no tasks listed in $$f"; exit 1; }; \
	  for t in $$tl; do tasks="$$tasks $(FORMAL_BUILD)/verdict/$$n@$$t"; done; \
	done; \
	t0=$$(date +%s); \
	$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $$tasks || exit 1; \
	total=0; bad=0; for v in $$tasks; do total=$$((total + 1)); \
	  if [ ! -s $$v ]; then echo "FAIL $$(basename $$v): no verdict"; bad=$$((bad + 1)); \
	  elif grep -q '^FAIL' $$v; then bad=$$((bad + 1)); fi; \
	done; \
	echo "formal: $$total tasks, $$bad failed, $$(( $$(date +%s) - t0 )) s, -j$(FORMAL_JOBS)"; \
	[ $$bad = 0 ]

$(FORMAL_BUILD)/verdict/%: FORCE
	@n=$(FORMAL_NAME); t=$(FORMAL_TASK); t0=$$(date +%s); w=$(FORMAL_BUILD)/$${n}_$$t; \
	f=$(firstword $(wildcard dv/formal/*/$(FORMAL_NAME).sby)); \
	MAKEFLAGS= MFLAGS= timeout -k 10 $(FORMAL_TIMEOUT) sby -f -d $$w $$f $$t > $$w.log 2>&1; \
	rc=$$?; st=$$(awk '{print $$1; exit}' $$w/status 2>/dev/null); \
	[ $$rc = 124 ] && st="TIMEOUT after $(FORMAL_TIMEOUT) s"; \
	known=$$(grep -v '^#' $(FORMAL_KNOWN) | awk -v n=$$n -v t=$$t '$$1 == n && $$2 == t'); \
	if [ -n "$$known" ]; then \
	  if [ "$$st" = FAIL ]; then v="KNOWN FAIL $$n $$t: $$(echo $$known | cut -d' ' -f3-)"; \
	  elif [ "$$st" = PASS ]; then v="PASS $$n $$t (listed as a known failure)"; \
	  else v="FAIL $$n $$t: $${st:-no status} (known failure expected)"; fi; \
	elif [ "$$st" = PASS ]; then v="PASS $$n $$t"; \
	else v="FAIL $$n $$t: $${st:-no status} ($$w.log)"; fi; \
	echo "$$v" > $@; echo "$$v ($$(( $$(date +%s) - t0 )) s)"

# Coverage of the last make test run (dv/coverage/report.py over $(SIM_BUILD)); without that
# run's data the report fails. make coverage-run runs the suite first.
SIM_BUILD ?= $(BUILD)/sim
coverage: venv
	$(VPY) dv/coverage/report.py --configs $(CONFIGS) --build-root $(SIM_BUILD)

coverage-run: venv
	@st=0; $(MAKE) test || st=1; $(MAKE) coverage || st=1; exit $$st

# Mutation check: every row of dv/mutants/mutants.tsv planted in a copy under build/mutants/.
# Files generated from the register description (rtl/regs/fl_ddrc_regs_gen.py says which).
regs: venv
	$(VPY) rtl/regs/fl_ddrc_regs_gen.py

# MUTANT_JOBS copies at a time (default: one per core; each copy's C++ compile takes two jobs).
# The unmutated copy builds first; the mutant copies follow and, with the compiler cache,
# compile only the files that their fault changes.
MUTANT_JOBS ?= $(shell nproc)
mutants: venv
	$(VPY) dv/mutants/run.py -j $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
