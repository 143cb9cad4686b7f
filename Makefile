# Malayaite-SFE build and test targets

SHELL := /bin/bash
TOP := mly_top
BUILD := build
VERILATOR ?= verilator
JOBS ?= 2
# Verilation only; the C++ is compiled by a sub-make so that it shares the job slots of make -j.
# Every variable without an initializer and every X the RTL assigns gets a value chosen at run time.
VFLAGS := --cc --exe --main --timing --assert -Wno-fatal -Irtl --output-split 5000 \
  --output-split-cfuncs 500 -CFLAGS -Wno-unused --x-initial unique --x-assign unique
OPT_FLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# Coverage builds (COVERAGE=1) count line and branch points of the RTL, and each run writes its own
# database
COVERAGE ?=
COV_VFLAGS = $(if $(COVERAGE),--coverage-line dv/coverage/tb_off.vlt)

# Compiler cache, when installed. Paths are taken relative to the checkout, so that copies of the
# tree (such as the mutant copies) hit the same entries, and headers that Verilator has only just
# written are cached too.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
UNITS := $(if $(wildcard dv/top/tb_top.sv),top) $(if $(wildcard dv/top_small/tb_top_small.sv),top_small) \
  $(sort $(notdir $(wildcard dv/unit/*)))
# Runs of make test share the machine, and the longest ones passed 15 minutes that way
RUN_TIMEOUT := 1800

tb_dir = $(if $(wildcard dv/unit/$(1)),dv/unit/$(1),dv/$(1))
runs_file = $(or $(RUNS),$(call tb_dir,$(1))/runs)
run_count = $(shell n=$$(grep -vc '^\#' $(call runs_file,$(1)) 2>/dev/null); echo $$(( n > 0 ? n : 1 )))
# RUN_NUMBERS_<unit> picks some lines of a runs file, keeping their run names
run_names = $(addprefix run-$(1).,$(or $(RUN_NUMBERS_$(1)),$(shell seq 1 $(call run_count,$(1)))))
SUBMAKE = $(MAKE) --no-print-directory --output-sync=target $(OWN_JOBS)
# A make started on its own takes JOBS job slots. Under a parent make -j it shares the parent's.
OWN_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

.PHONY: all lint elab test unit targets long model mutants coverage coverage-ci formal synth pnr gates \
  clean FORCE

all: lint elab test

# Verilator -Wall and slang on the shipped build
lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/mly.vlt -f rtl/mly.f --top-module $(TOP)
	# Casts to parameter widths are needed at the reduced sizes of the unit tests, useless at full size
	slang -f rtl/mly.f --top $(TOP) -Wextra -Wno-useless-cast -Werror

# Yosys fails on latches, loops, undriven and multiply driven nets. Every module is checked on its
# own. Then registers and RAMs are cut, and the logic left between ports is flattened and checked
# for loops across modules. The four engines differ only in ENGINE, which names an engine in
# simulation messages, so one engine is checked, alongside the rest, and stands for all four.
elab:
	mkdir -p $(BUILD)/elab
	$(SUBMAKE) $(BUILD)/elab/engine.il $(BUILD)/elab/rest.il
	yosys -q -l $(BUILD)/elab/join.log -p "read_rtlil $(BUILD)/elab/rest.il; \
	  read_rtlil $(BUILD)/elab/engine.il; script syn/elab_join.ys"

$(BUILD)/elab/engine.il: FORCE
	yosys -q -l $(BUILD)/elab/engine.log -p "script syn/elab_engine.ys; write_rtlil $@"

$(BUILD)/elab/rest.il: FORCE
	yosys -q -l $(BUILD)/elab/rest.log -p "script syn/elab.ys; write_rtlil $@"

# One testbench: dv/unit/$(U)/ or dv/$(U)/, with tb_$(U).sv with files.f, optional args and runs
# (RUNS names another runs file)
unit:
	@test -n "$(U)" || { echo "usage: make unit U=<unit>"; exit 2; }
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/$(U).fail $(BUILD)/results/$(U).*.pass $(BUILD)/results/$(U).*.fail
	@$(SUBMAKE) $(call run_names,$(U))
	@failed=$$(ls $(BUILD)/results/$(U).fail $(BUILD)/results/$(U).*.fail 2> /dev/null | wc -l); \
	  [ $$failed -eq 0 ] || { echo "$(U): $$failed failed"; exit 1; }

# Every unit and top-level testbench; known failures are reported but do not fail the target.
# Each testbench gets a make of its own, which builds it and then starts its runs. One make over
# every run would start all the builds first, because make starts the prerequisites of every goal
# before it comes back to the first goal, and the long top-level runs would then start last. The
# makes share the job slots of JOBS. Testbenches go longest first by CPU time, and within one the
# runs of SLOW_RUNS go first.
SLOW_RUNS := top.72 top.39 top.91 top.78 top.59 top.77 top.29 top.58 top.57 top.45 top.23 top.75 top_small.1 \
  top_small.2
UNIT_ORDER := top top_small reasm ftab out tcpt ctxm sbuf embr parse ctxm_sig age
test_order = $(filter $(UNITS),$(UNIT_ORDER)) $(filter-out $(UNIT_ORDER),$(UNITS))
test:
	@rm -rf $(BUILD)/results; mkdir -p $(BUILD)/results
	@$(SUBMAKE) -k $(addprefix test-,$(test_order)) || true
	@dv/summary.sh $(BUILD)/results dv/known_failures

test-%: FORCE
	@+$(SUBMAKE) -k $(filter $(call run_names,$*),$(addprefix run-,$(SLOW_RUNS))) $(call run_names,$*)

# A testbench that does not build leaves no sim, so each of its runs fails. The optimization level
# is set here per file, so a level given in a testbench's args is dropped.
.SECONDEXPANSION:
build-%: FORCE
	@mkdir -p $(BUILD)/unit/$* $(BUILD)/results
	@rm -f $(BUILD)/unit/$*/sim $(BUILD)/results/$*.fail
	@+start=$$(date +%s); TIMEFORMAT='%U %S'; \
	if usage=$$( { time { $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) -Mdir $(BUILD)/unit/$* -f $(call tb_dir,$*)/files.f \
	  $$(sed 's|\.\./\.\./\.\./|$(CURDIR)/|g; s|-CFLAGS -O[0-3sg]\b||g' $(call tb_dir,$*)/args 2>/dev/null) \
	  $(call tb_dir,$*)/tb_$*.sv --top-module tb_$* -o sim && \
	  { $(call compile,$*); }; } > $(BUILD)/unit/$*/build.log 2>&1; } 2>&1 ); then \
	  echo "built $* in $$(( $$(date +%s) - start )) s, $(call cpu_seconds) s CPU"; \
	else tail -30 $(BUILD)/unit/$*/build.log; echo "$*: build failed" | tee $(BUILD)/results/$*.fail; fi

# CPU seconds, user and system, of the children timed last, for planning the CI time on other machines
cpu_seconds = $$(echo $$usage | awk '{printf "%.1f", $$1 + $$2}')

# Verilator cannot split a coroutine, and a testbench's initial block with all its tasks inlined is
# one. gcc takes a quarter of an hour to optimize such a file, so every generated file far above the
# split size that holds an initial process is compiled at the slow-path level, with the slow-path
# header. So are the files that hold nothing but testbench processes, which a testbench can split
# into one coroutine per test with fork ... join, because their code runs rarely next to the
# design's. A large file of design code alone is optimized, because gcc takes well under a minute
# for it and the runs of its testbench depend on it.
compile = big=$$(cd $(or $(2),$(BUILD)/unit/$(1)) && { find . -maxdepth 1 -name '*.cpp' -size +4M -printf '%f\n' | \
  xargs -r grep -l '^VlCoroutine .*___eval_initial.*) {$$'; \
  grep -l '^VlCoroutine .*___eval_initial' *.cpp | xargs -r grep -L '^void .*) {$$'; } | \
  sed 's/^\.\///; s/\.cpp$$/.o/' | sort -u | tr '\n' ' '); \
  slow=(); [ -z "$$big" ] || slow=(--eval="$$big: override OPT_FAST = \$$(OPT_SLOW)" \
  --eval="$$big: VK_PCH_I_FAST = \$$(VK_PCH_I_SLOW)" --eval="$$big: Vtb_$(1)__pch.h.slow.gch"); \
  $(MAKE) -C $(or $(2),$(BUILD)/unit/$(1)) -f Vtb_$(1).mk $(OPT_FLAGS) $(OWN_JOBS) "$${slow[@]}" default

# Every run starts from random initial state: flip-flops, RAMs and testbench variables take values
# drawn from a seed that is the run number, so a run that fails repeats with the same state. A run
# stopped at RUN_TIMEOUT says so in its log.
RAND_ARGS = +verilator+rand+reset+2 +verilator+seed+$$number
run-%: build-$$(basename $$*) FORCE
	@unit=$(basename $*); number=$(subst .,,$(suffix $*)); dir=$(BUILD)/unit/$$unit; start=$$(date +%s); \
	args=$$(grep -v '^#' $(call runs_file,$(basename $*)) 2>/dev/null | sed -n "$${number}p"); TIMEFORMAT='%U %S'; \
	if [ ! -x $$dir/sim ]; then echo "FAIL $* (not built)" | tee $(BUILD)/results/$*.fail; \
	elif usage=$$( { time (cd $$dir && timeout --verbose $(RUN_TIMEOUT) ./sim $(RAND_ARGS) $$args +cases=$(CURDIR)/dv/tests/cases \
	    $(if $(COVERAGE),+verilator+coverage+file+coverage$$number.dat) > run$$number.log 2>&1); } 2>&1 ) && \
	    grep -q "TEST PASSED" $$dir/run$$number.log; then \
	  echo "PASS $* ($$(( $$(date +%s) - start )) s, $(call cpu_seconds) s CPU) $$args" | tee $(BUILD)/results/$*.pass; \
	else echo "FAIL $* ($$(( $$(date +%s) - start )) s, $(call cpu_seconds) s CPU) $$args" | tee $(BUILD)/results/$*.fail; \
	  tail -15 $$dir/run$$number.log; fi

FORCE:

# Targets 1 and 4 at full size on the top-level testbench, outside CI
# A whole run takes an hour or more, far past the time limit of a CI run
targets:
	@$(MAKE) --no-print-directory unit U=top RUNS=dv/top/runs_targets RUN_TIMEOUT=28800

# Top-level runs too long for CI, outside CI. dv/top/runs holds a scaled copy of each.
long:
	@$(MAKE) --no-print-directory unit U=top RUNS=dv/top/runs_long

# Murphi models of the context protocol, outside CI
model:
	mkdir -p $(BUILD)/model
	@for m in model/*.m; do n=$$(basename $$m .m); echo "== $$n"; \
	  rumur $$m --output $(BUILD)/model/$$n.c && \
	  gcc -O2 -mcx16 -o $(BUILD)/model/$$n $(BUILD)/model/$$n.c -lpthread && \
	  timeout 300 $(BUILD)/model/$$n || exit 1; done

# Line and branch coverage of the RTL, per unit against 90 %. The runs are built apart, and their
# databases are merged by verilator_coverage. A run that stops on an assertion or its time limit
# writes no database, and is named. make coverage takes every unit and top-level run and is outside
# CI. make coverage-ci leaves out the top-level runs of COVERAGE_CI_SKIP, which take a minute or more,
# the small top-level build, whose runs take minutes too, and the known failures, which stop before
# they write a database.
COV_DIR = $(BUILD)/coverage
COV_CI_DIR = $(BUILD)/coverage-ci
COVERAGE_CI_SKIP := 39 57 58 59 72 77
coverage_ci_top = $(filter-out $(COVERAGE_CI_SKIP) \
  $(patsubst top.%,%,$(filter top.%,$(file < dv/known_failures))),$(shell seq 1 $(call run_count,top)))

# Instrumented runs are slower, so the full set gets a longer time limit
coverage:
	$(call coverage_of,$(COV_DIR),RUN_TIMEOUT=5400)

coverage-ci:
	$(call coverage_of,$(COV_CI_DIR),RUN_NUMBERS_top="$(coverage_ci_top)" UNITS="$(filter-out top_small,$(UNITS))")

define coverage_of
@rm -rf $(1)/results $(1)/merged.* $(1)/unit/*/coverage*.dat
@+$(MAKE) --no-print-directory BUILD=$(1) COVERAGE=1 $(2) test || true
@for result in $(1)/results/*.*.pass $(1)/results/*.*.fail; do \
  [ -e "$$result" ] || continue; run=$$(basename $${result%.*}); \
  [ -e $(1)/unit/$${run%.*}/coverage$${run##*.}.dat ] || echo "no database: $$run"; done
@ls $(1)/unit/*/coverage*.dat > $(1)/databases
@echo "$$(wc -l < $(1)/databases) coverage databases"
verilator_coverage --write $(1)/merged.dat $$(cat $(1)/databases)
verilator_coverage --annotate $(1)/annotated $(1)/merged.dat
verilator_coverage --write-info $(1)/merged.info $(1)/merged.dat
python3 dv/coverage/report.py --dat $(1)/merged.dat \
  --exclude dv/coverage/exclusions --min 90 --missed $(1)/missed.txt
endef

# SymbiYosys proofs at small sizes. A proof is a .sby file of dv/formal, or file.task for one task
# of it. Anything but a pass fails the target: a counterexample, an undecided induction, an error
# or the time limit.
PROOFS := sbuf_pool sbuf_quota pstore ftab_inq.registered ftab_inq.pop ctxm_cells.cells2 fifo.flops_d2 fifo.flops_d5 fifo.ram_d4 fifo.ram_d5 \
  fifo.queue_d4 fifo.queue_d5 \
  reasm_range.records reasm_range.buffered \
  reasm_range.piece reasm_range.made reasm_range.sources reasm_range.ranges reasm_range.rules
PROOF_TIMEOUT := 480
formal:
	@rm -rf $(BUILD)/formal; mkdir -p $(BUILD)/formal
	@$(SUBMAKE) -k $(addprefix proof-,$(PROOFS)) || true
	@pass=$$(ls $(BUILD)/formal/*.pass 2>/dev/null | wc -l); echo "$$pass of $(words $(PROOFS)) proofs passed"; \
	  [ "$$pass" -eq $(words $(PROOFS)) ]

proof-%: FORCE
	@file=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); start=$$(date +%s); \
	mode=$$(awk '$$1 == "mode" {print $$2}' dv/formal/$$file.sby); \
	depth=$$(awk '$$1 == "depth" {print $$2}' dv/formal/$$file.sby); \
	if (cd dv/formal && timeout $(PROOF_TIMEOUT) sby -f -d $(CURDIR)/$(BUILD)/formal/$* $$file.sby $$task \
	    > $(CURDIR)/$(BUILD)/formal/$*.log 2>&1); then \
	  echo "PASS $* ($$mode$${depth:+, depth $$depth}) $$(( $$(date +%s) - start )) s" | tee $(BUILD)/formal/$*.pass; \
	else echo "FAIL $* $$(( $$(date +%s) - start )) s" | tee $(BUILD)/formal/$*.fail; \
	  grep -E "summary|ERROR|DONE" $(BUILD)/formal/$*.log | tail -8; fi

# Deliberate test bugs applied to copies of the RTL
mutants:
	MUTANT_JOBS=$(JOBS) dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

# Synthesis and layout with the OpenROAD flow, outside CI: the whole block, or one unit at full size
# with the same configuration and constraints. Both targets fail on a missing report or a report
# line that syn/report.sh does not understand.
# make synth fails on negative setup slack at either corner (WC, BC), reset ports left out. Hold is
# printed but not judged, because the clock is still ideal and the flow adds hold buffers only
# after clock tree synthesis.
# make pnr times the routed design with its extracted parasitics and fails on negative setup or
# hold slack at either corner, on any router DRC violation and on any unrouted net.
UNIT ?= $(TOP)
FLOW_DIR = $(BUILD)/flow/$(UNIT)
FLOW_RUN = $(MAKE) -C $(FLOW_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  PROJECT=$(CURDIR) UNIT=$(UNIT) WORK_HOME=$(CURDIR)/$(FLOW_DIR)
synth:
	mkdir -p $(FLOW_DIR)
	$(FLOW_RUN) synth
	$(FLOW_RUN) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_3_timing > /dev/null
	syn/report.sh $(FLOW_DIR)

pnr:
	mkdir -p $(FLOW_DIR)
	$(FLOW_RUN) finish
	MLY_TIMING=layout $(FLOW_RUN) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=6_signoff \
	  > /dev/null
	syn/report.sh --layout $(FLOW_DIR)

# Gate-level checks of one unit, outside CI, on its routed netlist where make pnr has run and on its
# synthesized one otherwise. Icarus starts the netlist from X and checks that every control output
# is known once reset is released. Verilator then runs one top-level test with the netlist in place
# of the unit's RTL. The netlist has no parameters left, so the ones mly_top passes are dropped with
# a warning. syn/config.mk synthesizes each unit with the values mly_top gives it.
GATE_TEST ?= +test=commands
GATE_DIR = $(BUILD)/gates/$(UNIT)
GATE_NETLIST = $(firstword $(wildcard $(FLOW_DIR)/results/asap7/$(UNIT)/base/6_final.v) \
  $(FLOW_DIR)/results/asap7/$(UNIT)/base/1_2_yosys.v)
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
gates:
	@test -s $(GATE_NETLIST) || { echo "no netlist of $(UNIT), run make synth UNIT=$(UNIT) first"; exit 1; }
	mkdir -p $(GATE_DIR)
	syn/gate_tb.sh $(GATE_NETLIST) $(UNIT) > $(GATE_DIR)/tb_gates.sv
	iverilog -g2012 -DMLY_ASAP7_MACROS -s tb_gates -o $(GATE_DIR)/reset.vvp $(GATE_DIR)/tb_gates.sv \
	  $(GATE_NETLIST) $(CELL_MODELS) syn/macro_models.sv 2> $(GATE_DIR)/reset_build.log
	vvp -n $(GATE_DIR)/reset.vvp | tee $(GATE_DIR)/reset.log
	grep -q "^GATES PASSED" $(GATE_DIR)/reset.log
	{ grep -vx "rtl/$(UNIT).sv" rtl/mly.f; grep -vx -- "-f rtl/mly.f" dv/top/files.f; \
	  printf '%s\n' $(GATE_NETLIST) $(CELL_MODELS) syn/gate_macros.sv; } > $(GATE_DIR)/files.f
	$(VERILATOR) $(VFLAGS) -Isyn -Wno-PINNOTFOUND -Mdir $(GATE_DIR)/top -f $(GATE_DIR)/files.f \
	  $$(sed 's|\.\./\.\./\.\./|$(CURDIR)/|g' dv/top/args) dv/top/tb_top.sv --top-module tb_top -o sim \
	  > $(GATE_DIR)/top_build.log 2>&1 || { tail -20 $(GATE_DIR)/top_build.log; exit 1; }
	{ $(call compile,top,$(GATE_DIR)/top); } >> $(GATE_DIR)/top_build.log 2>&1 || \
	  { tail -20 $(GATE_DIR)/top_build.log; exit 1; }
	cd $(GATE_DIR)/top && ./sim $(GATE_TEST) +cases=$(CURDIR)/dv/tests/cases > run.log 2>&1; \
	  tail -5 run.log; grep -q "TEST PASSED" run.log
