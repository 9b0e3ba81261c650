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

SV_FILES = $(shell find rtl sva tb -name '*.sv' -o -name '*.svh' 2>/dev/null | sort)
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
  clean coverage formal mutants pnr

help:
	@echo "make lint      Verilator -Wall and slang on both tops at several parameter"
	@echo "               sets, Verible format check of rtl/ sva/ tb/, docutils on doc/"
	@echo "make elab      Yosys read_slang of both tops: no latch, combinational loop,"
	@echo "               undriven or multiply driven net"
	@echo "make test      every test of tests/*.tests on Verilator and Icarus"
	@echo "               (TEST_ARGS='-k NAME --sim icarus -j N' narrows the run)"
	@echo "make ci        lint, elab and test, closing with 'N passed, N failed'"
	@echo "make clean     remove the lint, elab and test outputs under build/"
	@echo "make pnr       OpenROAD flow (sky130hd, slow and fast corners) of the wrapper,"
	@echo "               then the engine, in build/pnr/<top>/; needs FLOW_HOME and"
	@echo "               PDK_ROOT; not part of make ci"
	@echo "make coverage | formal | mutants   not yet available: they fail"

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

# Lint and elab count as one check each in the runner's closing line.
ci:
	@mkdir -p build; passed=0; failed=0; \
	for step in lint elab; do \
	  start=$$SECONDS; \
	  if $(MAKE) --no-print-directory -k $$step > build/$$step.log 2>&1; then \
	    echo "PASS $$step $$((SECONDS - start))s"; passed=$$((passed + 1)); \
	  else echo "FAIL $$step $$((SECONDS - start))s (log build/$$step.log)"; \
	    tail -n 40 build/$$step.log; failed=$$((failed + 1)); fi; \
	done; \
	$(PYTHON) tests/run.py --extra-pass $$passed --extra-fail $$failed $(TEST_ARGS)

clean:
	rm -rf build/sim build/run build/elab build/lint.log build/elab.log build/ci.log

coverage:
	@echo "make $@: not yet available"; exit 1

formal:
	@echo "make $@: not yet available"; exit 1

mutants:
	@echo "make $@: not yet available"; exit 1

# Layout of each top from its flow/<top>/config.mk, in a work folder git
# ignores; the wrapper first, as it takes minutes where the engine takes tens.
# Each run starts from an empty folder: the flow does not rerun a step when
# the settings or the constraints change. The flow is called as plain make, a
# build of its own, so that make -n pnr only prints the recipe.
# Sign-off is read from the flow's metrics: worst setup and hold slack over
# both corners, and the router's DRC count after its last iteration.
PNR_TOPS ?= wrapper engine engine64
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
