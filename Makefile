# herd-tam: lint, elaboration and tests of the engine and the wrapper.
# `make help` lists the targets; `make ci` is what continuous integration runs.
SHELL := bash
PYTHON ?= python3
TEST_ARGS ?=

# Tops: each has a module, a file list and parameter sets ("default", or N=V
# separated by commas) for lint and elab. A companion block adds itself here.
TOPS := engine wrapper
engine_TOP := herd_tam_engine
engine_F := rtl/engine.f
engine_LINT_SETS := default N_TILES=4,TAM_LATENCY=3 N_TILES=64 \
  N_TILES=5,TAM_W=3,CHAIN_LEN=15,TAM_LATENCY=1
engine_ELAB_SETS := default N_TILES=4 N_TILES=64
# The odd wrapper set has one excluded bit on each side and segments of
# unequal length.
wrapper_TOP := herd_tam_wrapper
wrapper_F := rtl/wrapper.f
wrapper_LINT_SETS := default \
  TAM_W=3,IN_W=7,OUT_W=5,IN_EXCLUDE=7'h08,OUT_EXCLUDE=5'h02,IN_SAFE=7'h05,OUT_SAFE=5'h11 \
  TAM_W=1,IN_W=1,OUT_W=1
wrapper_ELAB_SETS := $(wrapper_LINT_SETS)
# Companion blocks.
TOPS += tap
tap_TOP := herd_tam_tap
tap_F := rtl/tap.f
tap_LINT_SETS := default IR_W=3 IR_W=8
tap_ELAB_SETS := $(tap_LINT_SETS)
TOPS += prpg
prpg_TOP := herd_tam_prpg
prpg_F := rtl/prpg.f
prpg_LINT_SETS := default N_TILES=4,TAM_W=1,PRPG_W=16,CHAIN_LEN=15 \
  N_TILES=16,TAM_W=3,PRPG_W=24,CHAIN_LEN=50 N_TILES=64,PRPG_W=32 \
  N_TILES=5,TAM_W=3,PRPG_W=16,CHAIN_LEN=15
prpg_ELAB_SETS := $(prpg_LINT_SETS)
TOPS += misr
misr_TOP := herd_tam_misr
misr_F := rtl/misr.f
misr_LINT_SETS := default N_TILES=4,TAM_W=1,SIG_W=16,MISR_LATENCY=3 \
  N_TILES=64,TAM_W=8,SIG_W=32,MISR_LATENCY=0 N_TILES=5,TAM_W=3,SIG_W=24,MISR_LATENCY=1 \
  N_TILES=64,TAM_W=3,SIG_W=16,MISR_LATENCY=3 N_TILES=16,TAM_W=1,SIG_W=24,MISR_LATENCY=2
misr_ELAB_SETS := default N_TILES=4,TAM_W=1,SIG_W=16,MISR_LATENCY=3 \
  N_TILES=64,TAM_W=8,SIG_W=32,MISR_LATENCY=0 N_TILES=5,TAM_W=3,SIG_W=24,MISR_LATENCY=1

SV_FILES = $(shell find rtl sva tb formal -name '*.sv' -o -name '*.svh' 2>/dev/null | sort)
# Test-plan sections are parsed through doc/testplan.rst, which includes them.
DOC_FILES = $(filter-out doc/tp_%.rst,$(wildcard doc/*.rst))

VERILATOR_LINT := verilator --lint-only -Wall --quiet -Irtl lint/verilator.vlt
SLANG_LINT := slang -q -Irtl -f lint/slang.flags
# Yosys falls back to its default temporary folder: abc can hang under a long
# TMPDIR.
YOSYS := env -u TMPDIR yosys -q
DOC_CHECK := import sys, docutils.core as dc; \
  sys.excepthook = lambda kind, err, trace: sys.exit(f"docutils: {err}"); \
  [print("docutils:", p, dc.publish_doctree(open(p, encoding="utf-8").read(), \
  source_path=p, settings_overrides=dict(halt_level=2, report_level=2, \
  syntax_highlight="none")) and "ok", flush=True) for p in sys.argv[1:]]

comma := ,
define nl


endef
params = $(if $(filter default,$(1)),,$(subst $(comma), ,$(1)))
tag = $(subst =,-,$(subst $(comma),_,$(subst ',,$(1))))
# $(call elab_one,top,file list,name,set): the log's tail is shown on failure.
elab_one = ELAB_TOP=$(1) ELAB_FLIST=$(2) ELAB_PARAMS="$(filter-out default,$(4))" \
  ELAB_OUT=build/elab/$(3).il $(YOSYS) -l build/elab/$(3).log -c elab/elab.tcl \
  || { tail -n 30 build/elab/$(3).log; exit 1; }

.PHONY: help lint lint-verilator lint-slang lint-format lint-docs elab test ci \
  clean coverage formal mutants pnr netlist

help:
	@echo "make lint      Verilator -Wall and slang on every top of TOPS at several"
	@echo "               parameter sets, Verible format check of rtl/ sva/ tb/ formal/,"
	@echo "               docutils on doc/"
	@echo "make elab      Yosys read_slang of every top: no latch, combinational loop,"
	@echo "               undriven or multiply driven net"
	@echo "make test      every test of tests/*.tests on Verilator and Icarus"
	@echo "               (TEST_ARGS='-k NAME --sim icarus -j N' narrows the run)"
	@echo "make formal    SymbiYosys proofs of formal/herd_tam.sby, one line a property"
	@echo "make coverage  the engine's and the wrapper's tests with Verilator coverage:"
	@echo "               lines and branches per top, cover points, waivers"
	@echo "make mutants   the one-line faults of tests/mutants.tsv, each against its test"
	@echo "make ci        lint, elab, formal, coverage, mutants and test, closing with"
	@echo "               'N passed, N failed'"
	@echo "make clean     remove the outputs under build/ (not the layouts)"
	@echo "make pnr       OpenROAD flow (sky130hd, slow and fast corners) of each top of"
	@echo "               PNR_TOPS in build/pnr/<top>/; needs FLOW_HOME and PDK_ROOT;"
	@echo "               not part of make ci"
	@echo "make netlist   synthesized netlists of the engine and the wrapper simulated"
	@echo "               with the kit's cell models; needs FLOW_HOME and PDK_ROOT; not"
	@echo "               part of make ci"

lint: lint-verilator lint-slang lint-format lint-docs

lint-verilator:
	$(foreach t,$(TOPS),$(foreach s,$($(t)_LINT_SETS),$(VERILATOR_LINT) -f $($(t)_F) --top-module $($(t)_TOP) $(foreach p,$(call params,$(s)),"-G$(p)")$(nl)))

lint-slang:
	$(foreach t,$(TOPS),$(foreach s,$($(t)_LINT_SETS),$(SLANG_LINT) -f $($(t)_F) --top $($(t)_TOP) $(foreach p,$(call params,$(s)),-G "$(p)")$(nl)))

lint-format:
	@files="$(SV_FILES)"; bad=""; \
	for f in $$files; do verible-verilog-format --verify $$f >/dev/null 2>&1 || bad="$$bad $$f"; done; \
	if [ -n "$$bad" ]; then echo "needs verible-verilog-format --inplace:"; \
	  printf '  %s\n' $$bad; exit 1; fi; \
	echo "verible format: $(words $(SV_FILES)) files ok"

lint-docs:
	$(PYTHON) -c '$(DOC_CHECK)' $(DOC_FILES)

elab:
	@mkdir -p build/elab
	@$(foreach t,$(TOPS),$(foreach s,$($(t)_ELAB_SETS),$(call elab_one,$($(t)_TOP),$($(t)_F),$(t)_$(call tag,$(s)),$(s))$(nl)))

test:
	$(PYTHON) tests/run.py $(TEST_ARGS)

# Each step of CI_STEPS counts as one check in the runner's closing line; its
# log is kept in build/<step>.log and its summary lines are shown.
CI_STEPS := lint elab formal coverage mutants
ci:
	@mkdir -p build; passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  start=$$SECONDS; \
	  if $(MAKE) --no-print-directory -k $$step > build/$$step.log 2>&1; then \
	    echo "PASS $$step $$((SECONDS - start))s"; passed=$$((passed + 1)); \
	  else echo "FAIL $$step $$((SECONDS - start))s (log build/$$step.log)"; \
	    tail -n 40 build/$$step.log; failed=$$((failed + 1)); fi; \
	  grep -E '^(formal|coverage|mutant)' build/$$step.log | sed 's/^/  /'; \
	done; \
	$(PYTHON) tests/run.py --extra-pass $$passed --extra-fail $$failed $(TEST_ARGS)

clean:
	rm -rf build/sim build/run build/elab build/formal build/cov build/coverage build/mutants \
	  build/netlist build/*.log

# Coverage: every Verilator test of the engine's and the wrapper's manifests,
# built with line and user coverage in build/sim/verilator-cov/ (make test
# runs the same builds) and run in build/cov/; tests/coverage.py merges
# the data files, prints lines and branches per top and every cover point, and
# writes the report to build/coverage/. A failing test, a missing tool or data
# file, a figure under 90 %, a cover point never hit or a stale waiver of
# tests/coverage.waive fails the target.
COVERAGE_JOBS ?= $(shell nproc)

coverage:
	@command -v verilator_coverage >/dev/null || { echo "make coverage: verilator_coverage is not on PATH"; exit 1; }; \
	rm -rf build/cov/run/verilator-cov build/coverage; mkdir -p build/coverage; start=$$SECONDS; \
	$(PYTHON) tests/run.py --coverage --out build/cov --sim-dir build/sim -j $(COVERAGE_JOBS) \
	  > build/coverage/tests.log 2>&1; \
	tests_rc=$$?; grep -E '^(FAIL|BUILD FAILED|XPASS|no tests)|passed, ' build/coverage/tests.log; \
	echo "coverage: tests in $$((SECONDS - start))s (log build/coverage/tests.log)"; \
	$(PYTHON) tests/coverage.py --runs build/cov/run/verilator-cov --out build/coverage; cov_rc=$$?; \
	echo "coverage: $$((SECONDS - start))s in all"; \
	[ $$tests_rc -eq 0 ] && [ $$cov_rc -eq 0 ]

# SymbiYosys proofs: every task of formal/herd_tam.sby, in parallel, outputs in
# build/formal/. One line per task from its status file; a missing tool, an
# sby error or any status but PASS (an induction that does not close is
# UNKNOWN) fails the target.
FORMAL_SBY := formal/herd_tam.sby
FORMAL_JOBS ?= $(shell nproc)

formal:
	@for tool in yosys sby yosys-smtbmc yosys-abc yices-smt2; do \
	  command -v $$tool >/dev/null || { echo "make formal: $$tool is not on PATH"; exit 1; }; \
	done; \
	rm -rf build/formal/fv_*; mkdir -p build/formal; start=$$SECONDS; \
	TMPDIR=/tmp sby -f -j $(FORMAL_JOBS) --prefix build/formal/fv $(FORMAL_SBY) \
	  > build/formal/sby.log 2>&1; sby_rc=$$?; \
	tasks=$$(sby --dumptasks $(FORMAL_SBY)); passed=0; failed=0; \
	for task in $$tasks; do \
	  dir=build/formal/fv_$$task; \
	  case $$task in \
	    rr_*) name=tile_once_per_window; unit=herd_tam_seq ;; \
	    stall_*) name=no_strobe_in_stall; unit=herd_tam_seq+herd_tam_tam_port ;; \
	    rmw_*) name=no_read_of_pending_write; unit=herd_tam_seq+herd_tam_tam_port+herd_tam_checker ;; \
	    normal_*) name=normal_transparent; unit=herd_tam_wrapper ;; \
	    isolate_*) name=isolate_safe; unit=herd_tam_wrapper ;; \
	    bbm_*) name=break_before_make; unit=herd_tam_wrapper ;; \
	    *) name=$$task; unit=unknown ;; \
	  esac; \
	  params=$$(grep -o -- '-G [^ ]*' $$dir/config.sby 2>/dev/null | cut -c4- | grep -v '^PROPERTY=' | paste -sd, -); \
	  engine=$$(sed -n '/^\[engines\]/{n;p;}' $$dir/config.sby 2>/dev/null | tr ' ' '-'); \
	  depth=$$(sed -n 's/^depth //p' $$dir/config.sby 2>/dev/null); \
	  case $$engine in smtbmc-*) engine=$$engine-induction-k$$depth ;; esac; \
	  status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	  if [ "$$status" = PASS ]; then verdict=PASS; passed=$$((passed + 1)); \
	  else verdict=FAIL; failed=$$((failed + 1)); fi; \
	  echo "formal $$name $$unit $${params:-default} $${engine:-none} $$verdict"; \
	done; \
	echo "formal: $$passed passed, $$failed failed in $$((SECONDS - start))s (sby log build/formal/sby.log)"; \
	[ $$sby_rc -eq 0 ] || echo "formal: sby exited with status $$sby_rc"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ] && [ $$sby_rc -eq 0 ]

# Mutation run: each one-line fault of tests/mutants.tsv on a copy of the tree
# in build/mutants/<id>/, its killing test there on Verilator, all in
# parallel; one line per mutant and a total. Fails on a survivor that is not
# waived, an error (a build failure or a time-out is no kill), a stale table
# line, or a killing test that fails on the unchanged tree.
MUTANT_JOBS ?= $(shell nproc)

mutants:
	@$(PYTHON) tests/mutants.py -j $(MUTANT_JOBS)

# Layout of each top from its flow/<top>/config.mk, in a work folder git
# ignores; the wrapper first, as it takes minutes where the engine takes tens.
# Each run starts from an empty folder: the flow does not rerun a step when
# the settings or the constraints change. The flow is called as plain make, a
# build of its own, so that make -n pnr only prints the recipe.
# Sign-off is read from the flow's metrics: worst setup and hold slack over
# both corners, and the router's DRC count after its last iteration.
PNR_TOPS ?= wrapper engine tap prpg misr engine64
PNR_CHECK := import json, sys; \
  top, logs = sys.argv[1:3]; \
  metrics = {**json.load(open(logs + "/5_2_route.json")), **json.load(open(logs + "/6_report.json"))}; \
  setup, hold = metrics["finish__timing__setup__ws"], metrics["finish__timing__hold__ws"]; \
  drc = metrics["detailedroute__route__drc_errors"]; \
  print(f"pnr {top}: worst setup slack {setup:.3f} ns, worst hold slack {hold:.3f} ns, router DRC {drc}"); \
  sys.exit(0 if setup >= 0 and hold >= 0 and drc == 0 else f"pnr {top}: FAILED sign-off")

pnr:
	@test -n "$(FLOW_HOME)" || { echo "make pnr: FLOW_HOME (the OpenROAD flow's flow folder) is not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "make pnr: PDK_ROOT (the folder holding sky130A) is not set"; exit 1; }
	@failed=""; for top in $(PNR_TOPS); do \
	  rm -rf build/pnr/$$top; mkdir -p build/pnr/$$top; start=$$SECONDS; \
	  echo "pnr $$top: log build/pnr/$$top/flow.log"; \
	  if (cd build/pnr/$$top && make --no-print-directory -f $(FLOW_HOME)/Makefile \
	      DESIGN_CONFIG=$(CURDIR)/flow/$$top/config.mk NUM_CORES=$$(nproc)) > build/pnr/$$top/flow.log 2>&1; \
	  then echo "pnr $$top: flow done in $$((SECONDS - start))s"; \
	    $(PYTHON) -c '$(PNR_CHECK)' $$top build/pnr/$$top/logs/sky130hd/herd_tam_$$top/base \
	      || failed="$$failed $$top"; \
	  else tail -n 40 build/pnr/$$top/flow.log; echo "pnr $$top: flow FAILED"; failed="$$failed $$top"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "make pnr: FAILED:$$failed"; exit 1; fi; echo "make pnr: $(PNR_TOPS): pass"

# Gate-level checks before a release (not part of make ci): the OpenROAD
# flow's synthesis step for the engine (flow/engine, default parameters) and
# the wrapper at the chip bench's parameters (flow/wrapper_chip), in
# build/netlist/<top>/ on NETLIST_CORES cores; then Icarus with the kit's cell
# models: tb/netlist (every output of both tops known after reset from X, the
# engine's first run) and the top-level test top_inward on the netlists. A
# run passes as in tests/run.py. A missing tool, kit file or netlist fails.
NETLIST_TOPS := engine wrapper_chip
NETLIST_CORES ?= 2
NETLIST_CELLS = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/verilog
NETLIST_BUILD = iverilog -g2012 -DSIM -DFUNCTIONAL -DUNIT_DELAY= -Irtl -Itb \
  $(NETLIST_CELLS)/primitives.v $(NETLIST_CELLS)/sky130_fd_sc_hd.v rtl/herd_tam_pkg.sv \
  build/netlist/sim/engine_gates.v build/netlist/sim/wrapper_gates.v \
  tb/netlist/netlist_engine.sv tb/netlist/netlist_wrapper.sv
NETLIST_VERDICT = grep -q '^TEST PASSED' $(1) && \
  ! grep -qE 'TEST FAILED|%Error|%Fatal|Assertion failed|ERROR:|FATAL:' $(1)

netlist:
	@for tool in iverilog vvp $(PYTHON); do \
	  command -v $$tool >/dev/null || { echo "FAIL netlist: $$tool is not on PATH"; exit 1; }; \
	done; \
	test -f "$(FLOW_HOME)/Makefile" || { echo "FAIL netlist: FLOW_HOME holds no flow Makefile"; exit 1; }; \
	for cells in primitives.v sky130_fd_sc_hd.v; do \
	  test -f $(NETLIST_CELLS)/$$cells || { echo "FAIL netlist: no $(NETLIST_CELLS)/$$cells"; exit 1; }; \
	done; \
	rm -rf build/netlist; mkdir -p build/netlist/sim; failed=0; \
	for top in $(NETLIST_TOPS); do \
	  start=$$SECONDS; mkdir -p build/netlist/$$top; \
	  module=$$(sed -n 's/^export DESIGN_NAME *= *//p' flow/$$top/config.mk); \
	  gates=build/netlist/$$top/results/sky130hd/herd_tam_$$top/base/1_2_yosys.v; \
	  (cd build/netlist/$$top && make --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/flow/$$top/config.mk NUM_CORES=$(NETLIST_CORES) synth) \
	    > build/netlist/$$top/flow.log 2>&1; \
	  if grep -q "^module $$module(" $$gates 2>/dev/null; then \
	    sed "s/^module $$module(/module $${module}_gates(/" $$gates \
	      > build/netlist/sim/$${top%_chip}_gates.v; \
	    echo "PASS netlist synth $$top: $$(grep -c ' sky130_fd_sc_hd__' $$gates) cells, $$((SECONDS - start))s"; \
	  else echo "FAIL netlist synth $$top: no netlist (log build/netlist/$$top/flow.log)"; failed=1; fi; \
	done; \
	if [ $$failed = 0 ]; then \
	  if $(NETLIST_BUILD) -s herd_tam_netlist_tb -o build/netlist/sim/xcheck.vvp \
	      tb/common/wb_host.sv tb/common/wb_pattern_mem.sv tb/netlist/herd_tam_netlist_tb.sv \
	      > build/netlist/sim/xcheck_build.log 2>&1 && \
	    vvp -n build/netlist/sim/xcheck.vvp +seed=1 > build/netlist/sim/xcheck.log 2>&1 && \
	    $(call NETLIST_VERDICT,build/netlist/sim/xcheck.log); then \
	    echo "PASS netlist xcheck: every output of both tops known after reset from X, first run correct"; \
	  else echo "FAIL netlist xcheck (logs build/netlist/sim/xcheck*.log)"; failed=1; fi; \
	  mkdir -p build/netlist/sim/top_inward; \
	  if $(PYTHON) model/herd_tam_gen.py --case tests/cases/top_inward.case \
	      --out build/netlist/sim/top_inward > build/netlist/sim/top_inward/model.log 2>&1 && \
	    $(NETLIST_BUILD) -s herd_tam_top_tb -o build/netlist/sim/top.vvp \
	      $$(sed -n 's:^\(tb/[^ ]*\).*:\1:p' tb/top/top.f) > build/netlist/sim/top_build.log 2>&1 && \
	    vvp -n build/netlist/sim/top.vvp +rundir=build/netlist/sim/top_inward +seed=1 \
	      > build/netlist/sim/top_inward/log.txt 2>&1 && \
	    $(call NETLIST_VERDICT,build/netlist/sim/top_inward/log.txt); then \
	    echo "PASS netlist top_inward: engine and wrapper netlists around the behavioural tiles"; \
	  else echo "FAIL netlist top_inward (log build/netlist/sim/top_inward/log.txt)"; failed=1; fi; \
	fi; \
	[ $$failed = 0 ] && echo "make netlist: pass" || { echo "make netlist: FAILED"; exit 1; }
