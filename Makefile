# Sulmona-FHE build and check targets. See README.rst for what each runs.

BUILD   ?= build
PYTHON  ?= python3
JOBS    ?= 2
RTL_F   := rtl/sm_top.f
TOP     := sm_top

# shipped builds: name and parameter overrides
BUILDS        := default b4 b8 logn12 logn13 l2 axi128
G_default     :=
G_b4          := BUTTERFLIES=4
G_b8          := BUTTERFLIES=8
G_logn12      := LOGN_MAX=12
G_logn13      := LOGN_MAX=13
G_l2          := L_MAX=2
G_axi128      := AXI_DATA_W=128

# coverage build: make test COVERAGE=1 keeps its data, make coverage reports
COVERAGE  ?=
COV_BUILD := $(abspath $(BUILD))/cov
COV_FLAGS := --coverage-line --coverage-user
COV_ENV    = SM_BUILD=$(COV_BUILD) SM_VERILATOR_FLAGS="$(COV_FLAGS)"
COV_REPORT = $(PYTHON) dv/cover/report.py --build $(COV_BUILD) --flags "$(COV_FLAGS)"

# Verilator compiles through ccache when it is installed. The cache lives in
# the build folder, so a fresh clone starts empty and profits only within its
# own run (the runtime library and the unchanged files of every mutant).
CCACHE := $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros
export CCACHE_MAXSIZE ?= 10G
endif

vl_g    = $(foreach g,$(G_$(1)),-G$(g))
slang_g = $(foreach g,$(G_$(1)),-G $(g))

.PHONY: all lint lint-format format elab test test-unit test-top coverage formal formal-all e2e util synth pnr gls mutants clean ci

all: lint elab test

# CI simulates the suite once, with coverage, and reports coverage from that run
ci:
	$(MAKE) --no-print-directory lint
	$(MAKE) --no-print-directory elab
	$(MAKE) --no-print-directory test COVERAGE=1
	$(MAKE) --no-print-directory coverage
	$(MAKE) --no-print-directory formal
	$(MAKE) --no-print-directory mutants

lint: lint-format $(addprefix lint-,$(BUILDS))

# every RTL file must equal Verible's output under the committed flags
FORMAT_FILES = $(wildcard rtl/*.v rtl/*/*.v rtl/*/*.sv rtl/*.vh rtl/*/*.vh syn/ram/*.v syn/ram/*.sv)

lint-format:
	@command -v verible-verilog-format >/dev/null || { echo "verible-verilog-format not found"; exit 1; }
	@bad=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --flagfile=rtl/verible.flags $$f | cmp -s $$f - || { echo "not formatted: $$f"; bad=1; }; \
	done; [ $$bad -eq 0 ] && echo "format: $(words $(FORMAT_FILES)) files match rtl/verible.flags"

format:
	verible-verilog-format --flagfile=rtl/verible.flags --inplace $(FORMAT_FILES)

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module $(TOP) $(call vl_g,$*)
	slang --quiet -f $(RTL_F) --top $(TOP) $(call slang_g,$*)

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

ifeq ($(COVERAGE),1)
test:
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_BUILD)/suite.stamp
	@find $(COV_BUILD) -name '*.cov.dat' -delete
	$(COV_ENV) $(PYTHON) -m pytest -q -p no:cacheprovider -n $(JOBS) --maxschedchunk 1 dv/tests; \
	  status=$$?; $(COV_REPORT) --stamp $$status; exit $$status
else
test:
	$(PYTHON) -m pytest -q -p no:cacheprovider -n $(JOBS) --maxschedchunk 1 dv/tests
endif

# reuses the data of a make test COVERAGE=1 run of the same sources, else runs it
coverage:
	@$(COV_REPORT) --check-fresh || $(MAKE) --no-print-directory test COVERAGE=1 || true
	$(COV_REPORT)

test-unit:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/tests -k unit

test-top:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/tests -k top

formal:
	JOBS=$(JOBS) $(PYTHON) -m pytest -q -p no:cacheprovider dv/formal/test_formal.py

# as formal, with the reducer value proved at every prime instead of a sample
formal-all:
	SM_FORMAL_ALL=1 JOBS=$(JOBS) $(PYTHON) -m pytest -q -p no:cacheprovider dv/formal/test_formal.py

util:
	cd dv/tests && $(PYTHON) run_util.py

e2e:
	cd dv/tests && JOBS=$(JOBS) $(PYTHON) run_e2e.py

# bottom-up, four unit runs side by side (about 3 GB each at most), mapped
# with the ABC area script, which takes a quarter of the time on multipliers
SYNTH_JOBS ?= 4

synth:
	syn/run_synth.sh -u -a -j $(SYNTH_JOBS) -n full -p 10

# The reduced build is laid out one unit at a time from the same
# configuration and SDC (README). Every unit runs, and any failure fails the
# target. sm_scale is laid out inside sm_bconv, which instantiates it.
PNR_UNITS ?= sm_cmd sm_dma sm_spad sm_seq sm_ntt sm_mac sm_bconv

pnr:
	@failed=; for unit in $(PNR_UNITS); do syn/run_pnr.sh -t $$unit || failed="$$failed $$unit"; done; \
	  [ -z "$$failed" ] || { echo "layout failed:$$failed"; exit 1; }

gls:
	dv/gls/run.sh

mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS)

clean:
	rm -rf $(BUILD)
