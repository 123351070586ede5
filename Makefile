# Zander-CI build targets

TOP       ?= zci_top
PYTHON    ?= python3
ZCI_BUILD ?= $(CURDIR)/build
MODEL_DIR := $(ZCI_BUILD)/model
MODEL_TIME_LIMIT ?= 300
TEST_JOBS   ?= $(shell nproc)
TEST_RESULTS = $(ZCI_BUILD)/test-results.xml

export TMPDIR ?= /tmp

MACROS := $(sort $(wildcard dv/macros/*.sv))
MODELS := $(sort $(wildcard dv/murphi/*.m))

VERILATOR_LINT := verilator --lint-only -Wall rtl/zci_lint.vlt
SLANG_LINT     := slang --quiet -Wextra -Werror

# A unit is linted alone from its own file, with the rest found by module name.
ifeq ($(TOP),zci_top)
SIM_SOURCES   := -f dv/sim.f
SYNTH_SOURCES := -f dv/synth_sim.f
YOSYS_SOURCES := -f rtl/zci.f $(MACROS)
else
UNIT_PKGS     := $(filter-out rtl/zci_pkg.sv,$(sort $(wildcard rtl/zci_*_pkg.sv)))
SIM_SOURCES   := rtl/zci_pkg.sv $(UNIT_PKGS) rtl/$(TOP).sv -y rtl
SYNTH_SOURCES := +define+SYNTHESIS rtl/zci_pkg.sv $(UNIT_PKGS) rtl/$(TOP).sv -y rtl -y dv/macros
YOSYS_SOURCES := rtl/zci_pkg.sv $(UNIT_PKGS) rtl/$(TOP).sv -y rtl -y dv/macros
endif

BLACKBOXES := $(foreach m,$(MACROS),--blackboxed-module $(basename $(notdir $(m))))

.PHONY: all lint lint-sim lint-synth elab test coverage model prove clean

all: lint elab test

lint: lint-sim lint-synth

lint-sim:
	@echo "lint: simulation build, top $(TOP)"
	$(VERILATOR_LINT) $(SIM_SOURCES) --top-module $(TOP)
	$(SLANG_LINT) --libext .sv $(SIM_SOURCES) --top $(TOP)

lint-synth:
	@echo "lint: synthesis build, top $(TOP)"
	$(VERILATOR_LINT) $(SYNTH_SOURCES) --top-module $(TOP)
	$(SLANG_LINT) --libext .sv $(SYNTH_SOURCES) --top $(TOP)

elab:
	@echo "elab: yosys, top $(TOP)"
	@mkdir -p $(ZCI_BUILD)/elab
	yosys -q -l $(ZCI_BUILD)/elab/$(TOP).log -p " \
	  read_slang -D SYNTHESIS --libext .sv $(YOSYS_SOURCES) $(BLACKBOXES) --top $(TOP); \
	  hierarchy -check -top $(TOP); \
	  proc; \
	  opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	  check -assert; \
	  stat"
	@if grep -qi "latch inferred" $(ZCI_BUILD)/elab/$(TOP).log; then \
	  grep -i "latch inferred" $(ZCI_BUILD)/elab/$(TOP).log; echo "elab: latch found"; exit 1; fi
	@echo "elab: $(TOP) clean"

# Run the tests on TEST_JOBS workers, which share one build of each model. Each
# worker queues one test at a time, so the tests start in the order of dv/conftest.py.
test:
	@mkdir -p $(ZCI_BUILD)
	@rm -f $(TEST_RESULTS)
	ZCI_BUILD=$(ZCI_BUILD) PYTHONUNBUFFERED=1 $(PYTHON) -m pytest -v -n $(TEST_JOBS) --dist load --maxschedchunk 1 \
	  --durations=10 --junitxml=$(TEST_RESULTS) dv

# Run every test of make test with line and branch coverage, then report per unit.
# COVERAGE_TESTS picks a subset, whose runs replace their own earlier data and keep the rest.
# The report runs after failing tests too, and the target then fails with pytest's status.
COVERAGE_BUILD ?= $(ZCI_BUILD)/coverage
COVERAGE_TESTS ?= dv
COVERAGE_RESULTS = $(COVERAGE_BUILD)/test-results$(if $(filter dv,$(COVERAGE_TESTS)),,-partial).xml

coverage:
	@mkdir -p $(COVERAGE_BUILD)
	@if [ "$(COVERAGE_TESTS)" = dv ]; then \
	  rm -f $(COVERAGE_BUILD)/*/runs/*/coverage.dat $(COVERAGE_BUILD)/*/runs/*/fcov.json \
	    $(COVERAGE_BUILD)/test-results-partial.xml; fi
	@echo "coverage: running $(COVERAGE_TESTS) with coverage counters on $(TEST_JOBS) workers"
	@status=0; \
	ZCI_BUILD=$(COVERAGE_BUILD) ZCI_COVERAGE=1 PYTHONUNBUFFERED=1 $(PYTHON) -m pytest -v -n $(TEST_JOBS) \
	  --dist load --maxschedchunk 1 --durations=10 --junitxml=$(COVERAGE_RESULTS) $(COVERAGE_TESTS) || status=$$?; \
	$(PYTHON) dv/common/coverage_report.py $(COVERAGE_BUILD) --uncovered $(COVERAGE_BUILD)/uncovered.txt \
	  || status=$$?; \
	exit $$status

model:
	@mkdir -p $(MODEL_DIR)
	@test -n "$(MODELS)" || { echo "model: no dv/murphi/*.m found"; exit 1; }
	@set -e; for src in $(MODELS); do \
	  name=$$(basename $$src .m); \
	  echo "model: $$name"; \
	  rumur --output $(MODEL_DIR)/$$name.c $$src; \
	  gcc -O2 -mcx16 -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread; \
	  start=$$(date +%s); \
	  status=0; \
	  timeout $(MODEL_TIME_LIMIT) $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log 2>&1 || status=$$?; \
	  elapsed=$$(( $$(date +%s) - start )); \
	  grep -E "[0-9]+ states, [0-9]+ rules fired" $(MODEL_DIR)/$$name.log || true; \
	  if [ $$status -eq 124 ]; then echo "model: $$name timed out after $(MODEL_TIME_LIMIT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ]; then tail -n 40 $(MODEL_DIR)/$$name.log; echo "model: $$name failed"; exit 1; fi; \
	  echo "model: $$name passed in $$elapsed s"; \
	done

# Run the tracker proofs, two solvers at a time. Any result but a pass fails.
PROVE_TASKS ?= hazard hazard_unbounded retire cover

prove:
	@mkdir -p $(ZCI_BUILD)/prove
	@start=$$(date +%s); status=0; \
	cd dv/formal && sby -f -j 2 --prefix $(ZCI_BUILD)/prove/zci_trk zci_trk.sby $(PROVE_TASKS) || status=$$?; \
	echo "prove: finished in $$(( $$(date +%s) - start )) s"; exit $$status

clean:
	rm -rf $(ZCI_BUILD)

# Synthesis in the OpenROAD flow. The flow's make writes the netlist and SDC
# in one rule, which a parallel make runs twice at once, so every call of it
# runs one job (-j1) and any parallelism is across designs.

SYN_DESIGN ?= zci_top
SYN_DIR    := $(ZCI_BUILD)/syn
SYN_CORES  ?= $(shell nproc)
SYN_FLOW    = $(MAKE) -j1 --no-print-directory -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_DIR) \
              DESIGN_NAME=$(SYN_DESIGN) NUM_CORES=$(SYN_CORES)

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_DIR)
	@echo "synth: $(SYN_DESIGN) in $(SYN_DIR)"
	$(SYN_FLOW) synth
	@echo "synth: timing $(SYN_DESIGN) at the slow corner"
	$(SYN_FLOW) RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=1_3_report run

# Hierarchical synthesis. The top level is synthesized with its units as black
# boxes, then every unit once for each set of parameters that its instances
# take there (syn/hier.py reads them from the top netlist), and the joined
# netlist is timed. Run it with make -j3 to synthesize units side by side.
SYN_UNITS    := zci_trk zci_ace_port zci_lite_port zci_sf zci_lbuf zci_arb zci_mem_if \
                zci_snp zci_resp zci_regs zci_bar_dvm
SYN_TOP_DIR   = $(SYN_DIR)/results/asap7/zci_top/hier
SYN_PLAN      = $(SYN_DIR)/variants.mk
SYN_HIER      = $(SYN_FLOW) FLOW_VARIANT=hier DESIGN_NAME=zci_top SYNTH_BLACKBOXES="$(SYN_UNITS)"

.PHONY: synth-hier synth-variants

synth-hier:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_DIR)
	@echo "synth: zci_top with its units as black boxes in $(SYN_DIR)"
	$(SYN_HIER) $(SYN_TOP_DIR)/1_2_yosys.v
	$(PYTHON) syn/hier.py plan $(SYN_TOP_DIR)/1_2_yosys.v rtl $(SYN_PLAN) --order "$(SYN_UNITS)"
	$(MAKE) --no-print-directory synth-variants ZCI_SYN_PLAN=$(SYN_PLAN)
	$(PYTHON) syn/hier.py join $(SYN_TOP_DIR)/1_2_yosys.v $(SYN_PLAN) $(SYN_DIR)/results/asap7 \
	  $(SYN_TOP_DIR)/zci_top_joined.v
	@echo "synth: timing the joined netlist of zci_top at the slow corner"
	ZCI_NETLIST=$(SYN_TOP_DIR)/zci_top_joined.v $(SYN_HIER) RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
	  RUN_LOG_NAME_STEM=1_3_report run

ifdef ZCI_SYN_PLAN
include $(ZCI_SYN_PLAN)
endif

synth-variants: $(addprefix synth-variant-,$(SYN_VARIANTS))

synth-variant-%:
	@echo "synth: $(SYN_VARIANT_$*) with $(or $(SYN_PARAMS_$*),its defaults) as $*"
	$(SYN_FLOW) DESIGN_NAME=$(SYN_VARIANT_$*) FLOW_VARIANT=$* VERILOG_TOP_PARAMS="$(SYN_PARAMS_$*)" \
	  $(SYN_DIR)/results/asap7/$(SYN_VARIANT_$*)/$*/1_2_yosys.v

# Port budgets of the units, from the unit and top netlists of a synth-hier
# run. BUDGET_OVERRIDES takes UNIT=NETLIST pairs that replace the run's
# netlists of a unit, and every unit is then timed alone with the new budgets.
BUDGET_SYN_DIR   ?= $(SYN_DIR)
BUDGET_OVERRIDES ?=

.PHONY: budgets
budgets:
	@test -n "$(FLOW_HOME)" || { echo "budgets: FLOW_HOME is not set"; exit 1; }
	@echo "budgets: from the synth-hier run in $(BUDGET_SYN_DIR)"
	$(PYTHON) syn/budget.py $(BUDGET_SYN_DIR) syn/layout/budgets.tcl --check \
	  --platform $(FLOW_HOME)/platforms/asap7 --work $(ZCI_BUILD)/budgets \
	  $(foreach pair,$(BUDGET_OVERRIDES),--override $(pair))

# Mutation testing
MUTANT_JOBS ?= $(shell nproc)
MUTANT_ARGS ?=

.PHONY: mutants
mutants:
	ZCI_BUILD=$(ZCI_BUILD) PYTHONUNBUFFERED=1 $(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) $(MUTANT_ARGS)

# Layout in the OpenROAD flow, from synthesis to GDS. The design is laid out
# unit by unit, and the units past 40,000 cells at the reduced sizes that
# their files in syn/layout give (ZCI_LAYOUT). Plain make pnr lays out every
# unit of PNR_UNITS, PNR_JOBS at a time, and fails if any of them fails.
PNR_DIR   := $(ZCI_BUILD)/pnr
PNR_CORES ?= 4
PNR_JOBS  ?= 1
PNR_UNITS ?= zci_bar_dvm zci_resp zci_mem_if zci_arb zci_snp zci_regs zci_sf zci_lbuf \
             zci_ace_port zci_lite_port zci_trk
PNR_FLOW   = $(MAKE) -j1 --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) \
             DESIGN_NAME=$(SYN_DESIGN) NUM_CORES=$(PNR_CORES) ZCI_LAYOUT=1

.PHONY: pnr pnr-unit pnr-report pnr-retime

ifeq ($(SYN_DESIGN),zci_top)
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@echo "pnr: $(PNR_UNITS), $(PNR_JOBS) at a time"
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || status=$$?; \
	 for unit in $(PNR_UNITS); do \
	   $(MAKE) --no-print-directory -s pnr-report SYN_DESIGN=$$unit 2>&1 | tail -n 1; \
	 done; \
	 exit $$status

pnr-unit-%:
	@mkdir -p $(ZCI_BUILD)
	@$(MAKE) --no-print-directory -j1 pnr-unit SYN_DESIGN=$* > $(ZCI_BUILD)/pnr-$*.log 2>&1 \
	  || { tail -n 30 $(ZCI_BUILD)/pnr-$*.log; echo "pnr: $* failed, see $(ZCI_BUILD)/pnr-$*.log"; exit 1; }
	@echo "pnr: $* passed"
else
pnr: pnr-unit
endif

pnr-unit:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@echo "pnr: $(SYN_DESIGN) in $(PNR_DIR) on $(PNR_CORES) cores"
	$(PNR_FLOW) finish
	$(MAKE) --no-print-directory pnr-report SYN_DESIGN=$(SYN_DESIGN)

pnr-report:
	$(PYTHON) syn/layout_report.py $(PNR_DIR) $(SYN_DESIGN)

# Time a finished layout again under the current SDC, for a layout made before
# the port budgets changed
pnr-retime:
	rm -f $(PNR_DIR)/reports/asap7/$(SYN_DESIGN)/base/6_retime.rpt
	$(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/layout/retime.tcl RUN_LOG_NAME_STEM=retime run
	$(PYTHON) syn/layout_report.py $(PNR_DIR) $(SYN_DESIGN) --retimed

# Gate-level checks of the unit netlists of a synth-hier run. gate-x takes
# every variant netlist of a unit from X through reset in Icarus, and gate-top
# runs the top-level test once for each unit with its netlists in place of
# its RTL, because the joined netlist is too large for either simulator.
GATE_SYN_DIR ?= $(SYN_DIR)
GATE_UNITS   ?= zci_resp zci_bar_dvm zci_arb zci_mem_if zci_snp zci_regs zci_lbuf zci_sf \
                zci_lite_port zci_ace_port zci_trk
GATE_TEST    ?= tb_top:RandomTest
GATE_RUN      = ZCI_BUILD=$(ZCI_BUILD) PYTHONUNBUFFERED=1 $(PYTHON) dv/gate/gate.py \
                --syn-dir $(GATE_SYN_DIR) --platform $(FLOW_HOME)/platforms/asap7

.PHONY: gate gate-x gate-top

gate:
	@$(MAKE) --no-print-directory gate-x; x=$$?; \
	 $(MAKE) --no-print-directory gate-top; top=$$?; \
	 test $$x -eq 0 && test $$top -eq 0

gate-x:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@echo "gate: reset from X of $(GATE_UNITS) from $(GATE_SYN_DIR)"
	$(GATE_RUN) x $(GATE_UNITS)

gate-top:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@echo "gate: $(GATE_TEST) with the netlist of each of $(GATE_UNITS) from $(GATE_SYN_DIR)"
	$(GATE_RUN) top --test $(GATE_TEST) $(GATE_UNITS)
