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

.PHONY: all lint lint-format format elab test regress test-unit test-top coverage formal formal-all e2e rot-e2e util synth pnr gls mutants clean ci

all: lint elab test

# CI runs lint, elab, the test subset and the coverage report in one lane, and
# the proofs and then the mutants in another. Below four jobs the lanes run one
# after the other and each target takes every job, because two lanes on two
# cores leave a core idle once the shorter one ends, and more jobs than cores
# stretch each mutant test and sby call towards its wall-clock limit. From four
# jobs the lanes run side by side with half the jobs each, so that the proofs
# and the mutants fill the cores that the tail of the test subset leaves idle.
# Every target writes its log to build/ci and runs to its end, and CI fails
# when any of them fails or leaves no result.
CI_LOGS       := $(BUILD)/ci
CI_TARGETS    := lint elab test coverage formal mutants
CI_LANE_JOBS  := $(shell echo $$(( $(JOBS) >= 4 ? $(JOBS) / 2 : $(JOBS) )))
CI_TEST_JOBS  := $(shell echo $$(( $(JOBS) >= 4 ? $(JOBS) - $(JOBS) / 2 : $(JOBS) )))
CI_LINT_JOBS  := $(shell echo $$(( $(CI_TEST_JOBS) > 1 ? $(CI_TEST_JOBS) - 1 : 1 )))

ci_step = step_start=$$(date +%s); echo "ci: $(1) started"; \
  $(MAKE) --no-print-directory $(2) > $(CI_LOGS)/$(1).log 2>&1; status=$$?; \
  minutes=$$(awk "BEGIN {printf \"%.1f\", ($$(date +%s) - $$step_start) / 60}"); \
  echo "$$status $$minutes" > $(CI_LOGS)/$(1).status; \
  if [ $$status -eq 0 ]; then echo "ci: $(1) passed in $$minutes min"; \
  else echo "ci: $(1) FAILED (status $$status) in $$minutes min"; fi

ci_checks = ( $(call ci_step,lint,-j$(CI_LINT_JOBS) lint) ) & \
  ( $(call ci_step,elab,elab) ) & wait; \
  $(call ci_step,test,test COVERAGE=1 JOBS=$(CI_TEST_JOBS)); \
  $(call ci_step,coverage,coverage)
ci_proofs = $(call ci_step,formal,formal JOBS=$(CI_LANE_JOBS)); \
  $(call ci_step,mutants,mutants JOBS=$(CI_LANE_JOBS))

ci:
	@rm -rf $(CI_LOGS) && mkdir -p $(CI_LOGS)
	@start=$$(date +%s); \
	  if [ $(JOBS) -ge 4 ]; then \
	    ( $(ci_checks) ) & ( $(ci_proofs) ) & wait; \
	  else \
	    $(ci_checks); $(ci_proofs); \
	  fi; \
	  echo "$$(( $$(date +%s) - start ))" > $(CI_LOGS)/wall.txt
	@failed=; \
	  for target in $(CI_TARGETS); do \
	    read status minutes < $(CI_LOGS)/$$target.status 2>/dev/null || status=; \
	    if [ "$$status" != 0 ]; then \
	      failed="$$failed $$target"; \
	      echo; echo "==== $$target: last lines of $(CI_LOGS)/$$target.log"; \
	      tail -n 60 $(CI_LOGS)/$$target.log 2>/dev/null || echo "no log"; \
	    fi; \
	  done; \
	  echo; echo "==== make ci, $(JOBS) jobs, $$(awk '{printf "%.1f", $$1 / 60}' $(CI_LOGS)/wall.txt) min wall"; \
	  for target in $(CI_TARGETS); do \
	    read status minutes < $(CI_LOGS)/$$target.status 2>/dev/null || { status=; minutes=-; }; \
	    case "$$status" in 0) result=pass ;; "") result="FAIL (no result)" ;; *) result="FAIL (status $$status)" ;; esac; \
	    last=$$(grep -E -i '(passed|failed|error|match|mutants:|proven|pass in)' $(CI_LOGS)/$$target.log 2>/dev/null | tail -n 1 | cut -c1-100); \
	    printf '%-9s %-18s %6s min  %s\n' "$$target" "$$result" "$$minutes" "$$last"; \
	  done; \
	  [ -z "$$failed" ] || { echo "make ci failed:$$failed"; exit 1; }

lint: lint-format $(addprefix lint-,$(BUILDS)) $(addprefix lint-rot-,$(BUILDS))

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

lint-rot-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall rtl/lint.vlt -f rtl/sm_rot_top.f --top-module sm_rot_top $(call vl_g,$*)
	slang --quiet -f rtl/sm_rot_top.f --top sm_rot_top $(call slang_g,$*)

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# make test runs the items without the regress mark, which is what CI runs.
# make regress runs every item, the long model cases and the other builds too.
TEST_SELECT ?= -m "not regress"
PYTEST_RUN   = $(PYTHON) -m pytest -q -p no:cacheprovider -n $(JOBS) --maxschedchunk 1 $(TEST_SELECT) dv/tests

ifeq ($(COVERAGE),1)
test:
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_BUILD)/suite.stamp
	@find $(COV_BUILD) -name '*.cov.dat' -delete
	$(COV_ENV) $(PYTEST_RUN); \
	  status=$$?; $(COV_REPORT) --stamp $$status; exit $$status
else
test:
	$(PYTEST_RUN)
endif

regress:
	@$(MAKE) --no-print-directory test TEST_SELECT=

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

# as formal, with the reducer range and value proved at every prime instead of a sample
formal-all:
	SM_FORMAL_ALL=1 JOBS=$(JOBS) $(PYTHON) -m pytest -q -p no:cacheprovider dv/formal/test_formal.py

util:
	cd dv/tests && JOBS=$(JOBS) $(PYTHON) run_util.py

e2e:
	cd dv/tests && JOBS=$(JOBS) $(PYTHON) run_e2e.py

rot-e2e:
	cd dv/tests && JOBS=$(JOBS) $(PYTHON) run_rot_e2e.py

# bottom-up, four unit runs side by side (about 3 GB each at most), mapped
# with the ABC area script, which takes a quarter of the time on multipliers
SYNTH_JOBS ?= 4

synth:
	syn/run_synth.sh -u -a -j $(SYNTH_JOBS) -n full -p 10

# The layout build is laid out bottom-up from one configuration and SDC
# (README). Each block is laid out on its own first, every other unit than
# sm_seq and sm_cmd with its blocks placed as macros, and sm_top with its
# seven units placed as macros (syn/pnr/layouts.txt). Layouts run side by side
# within PNR_MEMORY GiB, and the target fails if any layout fails or is not
# run.
PNR_JOBS ?= 4
PNR_MEMORY ?= 20

pnr:
	$(PYTHON) syn/pnr/run_all.py -j $(PNR_JOBS) -m $(PNR_MEMORY)

gls:
	dv/gls/run.sh

mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS)

clean:
	rm -rf $(BUILD)
