# Bamberg-TCSPC: lint, elaboration, tests and mutation testing.
#   make lint test coverage elab formal mutants mutant-proofs   what CI runs (.ci/run)
# BUILD is the output folder (git-ignored); RTL is the RTL folder, which mutation runs point
# at a mutated copy. Tests are listed in dv/tests/Makefile.inc.

BUILD     ?= build
RTL       ?= rtl
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
NPROC     ?= $(shell nproc 2>/dev/null || echo 2)

RTL_F    = $(RTL)/bmb_tcspc.f
MODELS_F = dv/models/models.f
BUILDS   = 0 1 2

# Hash of everything a test reads, so the mutation runner can trust the verdicts of make test
INPUTS_HASH = $(shell find $(RTL) dv sw -type f -not -name '*.pyc' | LC_ALL=C sort | xargs cat | \
                sha256sum | cut -c 1-16)

# Lint: every build through Verilator -Wall (waivers in dv/lint/verilator.vlt) and slang
# -Wextra; any warning fails. slang's useless-cast (a cast that a parameter set makes a
# no-op) and case-redundant-default (a default in a unique case) are off.
LINT_TOP        = dv/lint/bmb_lint_top.sv
VERILATOR_LINT  = $(VERILATOR) --lint-only -Wall --top-module bmb_lint_top dv/lint/verilator.vlt
SLANG_LINT      = $(SLANG) --top bmb_lint_top -Wextra -Wno-useless-cast \
                  -Wno-case-redundant-default -Werror --error-limit 50

# Reset use. The -Wall pass waives SYNCASYNCNET, because every assertion's
# "disable iff (!rst_ni)" reads the reset synchronously. This pass defines SYNTHESIS, which
# removes the assertions, and fails on any synchronous use of an asynchronous reset in logic.
VERILATOR_RESET_LINT = $(VERILATOR) --lint-only -DSYNTHESIS -Wno-lint -Wno-style \
                       -Wwarn-SYNCASYNCNET --top-module bmb_lint_top

LINT_VERILATOR = $(addprefix lint-verilator-,$(BUILDS))
LINT_RESET     = $(addprefix lint-reset-,$(BUILDS))
LINT_SLANG     = $(addprefix lint-slang-,$(BUILDS))

.PHONY: all lint elab test mutants mutant-proofs clean $(LINT_VERILATOR) $(LINT_RESET) \
        $(LINT_SLANG)

all: lint test elab

lint: $(LINT_VERILATOR) $(LINT_RESET) $(LINT_SLANG)
	@echo "lint: builds $(BUILDS) clean in Verilator, the reset-use pass and slang"

# Static pattern rules: a plain pattern rule is never used for a .PHONY target
$(LINT_VERILATOR): lint-verilator-%:
	@echo "== lint: Verilator, build $*"
	$(VERILATOR_LINT) -GBuild=$* -F $(RTL_F) -F $(MODELS_F) $(LINT_TOP)

$(LINT_RESET): lint-reset-%:
	@echo "== lint: Verilator reset use (SYNTHESIS, SYNCASYNCNET), build $*"
	$(VERILATOR_RESET_LINT) -GBuild=$* -F $(RTL_F) -F $(MODELS_F) $(LINT_TOP)

$(LINT_SLANG): lint-slang-%:
	@echo "== lint: slang, build $*"
	$(SLANG_LINT) -G Build=$* -F $(RTL_F) -F $(MODELS_F) $(LINT_TOP)

# Elaboration in Yosys: default build, macros as black boxes; fails on latches, loops,
# undriven or multiply driven nets
elab:
	@echo "== elab: Yosys, build 0, top bmb_tcspc"
	YOSYS=$(YOSYS) syn/elab.sh $(RTL_F) $(BUILD)/elab

# Tests: every name in TESTS runs as make target test-<name>
include dv/tests/Makefile.inc

# The runner gets a plain "make" for the reason given at the mutants target below
test:
	$(PYTHON) dv/tests/run_tests.py --make make --build $(BUILD) --jobs $(TEST_JOBS) \
	  --cores $(TEST_BUILD_CORES) --builds "$(TEST_BUILDS)" --build-of "$(TEST_BUILD_OF)" \
	  --durations $(TEST_DURATIONS) \
	  --inputs-hash $(INPUTS_HASH) $(if $(TEST_RECORD),--record $(TEST_RECORD)) $(TESTS)

# Coverage of the last make test run, merged from the data file each test left in
# $(BUILD)/coverage (doc/verification.rst, Coverage). Tests are not rerun. A unit named in
# COVERAGE_KNOWN_SHORT, with its reason in COVERAGE_REASON_<unit>, is reported below the
# target but does not fail.
COVERAGE_TARGET      := 90
COVERAGE_KNOWN_SHORT ?=
# Cover points of the test plan that no test reaches yet, each with its reason in
# COVERAGE_REASON_<point>; reported as KNOWN MISSED, not failed
COVERAGE_KNOWN_MISSED ?=

.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/coverage_report.py --build $(BUILD) --rtl $(RTL) \
	  --verilator-coverage $(VERILATOR_COVERAGE) --target $(COVERAGE_TARGET) \
	  --exclusions dv/coverage/exclusions.tsv --cover-points dv/coverage/cover_points.tsv \
	  --build-of "top-small-%=1 top-wide-%=2 top-%=0" \
	  $(foreach unit,$(COVERAGE_KNOWN_SHORT),--known-short "$(unit)=$(COVERAGE_REASON_$(unit))") \
	  $(foreach point,$(COVERAGE_KNOWN_MISSED),--known-missed "$(point)=$(COVERAGE_REASON_$(point))") \
	  $(TESTS)

# Mutation testing: the rows of dv/mutants/mutants.tsv and dv/mutants/reported.tsv, each
# compiled once from a mutated copy of rtl/ and run against its own target, MUTANT_JOBS rows
# at a time on NPROC cores.
# The runner gets a plain "make", not $(MAKE), so that make -n only prints this line.
# A target that passed in make test on the same sources (results in $(BUILD)/logs) needs no
# baseline run. MUTANT_RECORD=<file> writes the measured row times. The rows share their
# C++ objects through ccache in MUTANT_CCACHE when ccache is installed. MUTANT_WAIT=<file>
# starts the rows beside a make test that runs while the file exists, and takes the
# baselines after it (.ci/run).
MUTANT_JOBS    ?= $(NPROC)
MUTANT_TIMEOUT ?= 900
MUTANT_IDS     ?=
MUTANT_RECORD  ?=
MUTANT_CCACHE  ?= $(if $(shell command -v ccache 2> /dev/null),$(BUILD)/ccache)
MUTANT_WAIT    ?=

# Single runs of a test that rows name as their targets, each with the test it belongs to and a
# compile-only target
MUTANT_PART_OF := accum-run-*=test-accum soak-accum=test-accum fine-*=test-fine \
                  result-run-*=test-result

.PHONY: $(addprefix build-accum-run-,$(ACCUM_BUILDS)) build-soak-accum \
        $(addprefix build-result-run-,$(RESULT_BUILDS)) $(addprefix build-,$(FINE_RUNS))
$(addprefix build-accum-run-,$(ACCUM_BUILDS)): build-accum-run-%: $(ACCUM_DIR)/build%/Vtb_accum
build-soak-accum: $(ACCUM_DIR)/build0/Vtb_accum
$(addprefix build-result-run-,$(RESULT_BUILDS)): build-result-run-%: $(RESULT_DIR)/build%/Vtb_result
$(addprefix build-fine-random-,$(FINE_BUILDS)): build-fine-random-%: $(FINE_DIR)/%/Vtb_fine
$(addprefix build-fine-directed-,$(FINE_BUILDS)): build-fine-directed-%: $(FINE_DIR)/%/Vtb_fine
build-fine-deadline build-fine-abort build-fine-watchdog build-fine-burst \
  build-fine-sweep: $(FINE_DIR)/default/Vtb_fine

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv \
	  --table dv/mutants/reported.tsv --rtl $(RTL) \
	  --build $(BUILD)/mutants --cores $(NPROC) --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) --make make $(if $(MUTANT_IDS),--ids $(MUTANT_IDS)) \
	  --test-results $(BUILD)/logs/results.tsv --inputs-hash $(INPUTS_HASH) \
	  --verilator $(VERILATOR) $(if $(MUTANT_CCACHE),--ccache $(MUTANT_CCACHE)) \
	  $(if $(MUTANT_WAIT),--wait-while $(MUTANT_WAIT)) --part-of "$(MUTANT_PART_OF)" \
	  $(if $(MUTANT_RECORD),--record $(MUTANT_RECORD))

# Equivalence proofs behind the waivers of mutants.tsv (dv/mutants/proofs/), all of them or
# the rows in MUTANT_IDS
mutant-proofs:
	TMPDIR=/tmp $(PYTHON) dv/mutants/prove_mutants.py --table dv/mutants/mutants.tsv --rtl $(RTL) \
	  --build $(BUILD)/mutant_proofs --yosys $(YOSYS) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# Formal proofs: every SymbiYosys proof under dv/formal, FORMAL_JOBS at a time, or the ones in
# FORMAL_NAMES (doc/formal.rst). FORMAL_TASKS limits the solver processes of each proof.
FORMAL_JOBS  ?= $(NPROC)
FORMAL_NAMES ?=
FORMAL_TASKS ?= 0

.PHONY: formal
formal:
	TMPDIR=/tmp $(PYTHON) dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) \
	  --sby-jobs $(FORMAL_TASKS) $(FORMAL_NAMES)

# Deliberate test bug of the interrupt queue proof, checked by bounded model checking on a
# copy of the RTL. It passes when the fault is caught (doc/formal.rst, Fault checks)
.PHONY: formal-lost-fault
formal-lost-fault:
	TMPDIR=/tmp $(PYTHON) dv/formal/irq_queue/lost_fault.py --build $(BUILD)/formal

clean:
	rm -rf $(BUILD)

# ASAP7 synthesis through the OpenROAD flow in FLOW_HOME, then OpenSTA at the slow corner.
# SYNTH_BUILD picks the default build (summary in $(BUILD)/synth/synth_report.txt) or the
# small one for the gate-level runs ($(BUILD)/synth_small).
SYNTH_BUILD ?= default
SYNTH_SUFFIX = $(if $(filter small,$(SYNTH_BUILD)),_small)
SYNTH_DIR    = $(BUILD)/synth$(SYNTH_SUFFIX)

.PHONY: synth
synth:
	syn/synth.sh $(RTL) $(SYNTH_DIR) $(SYNTH_BUILD)

# Layout of each unit through the OpenROAD flow, from synthesis to detailed routing, with
# timing at the slow and the fast corner. UNIT picks one unit, otherwise every unit in
# PNR_UNITS runs in turn. Reports go to $(BUILD)/pnr/<unit>/pnr_report.txt.
PNR_UNITS ?= bmb_regs bmb_peak bmb_fine bmb_seq bmb_result bmb_ingress bmb_accum_bank
UNIT      ?=
NUM_CORES ?= $(NPROC)

.PHONY: pnr
pnr:
	@units="$(strip $(or $(UNIT),$(PNR_UNITS)))"; \
	if [ -z "$$units" ]; then echo "pnr: FAILED: no unit to lay out"; exit 1; fi; \
	failed=""; \
	for unit in $$units; do \
	  NUM_CORES=$(NUM_CORES) syn/pnr.sh $(RTL) $(BUILD)/pnr/$$unit $$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED:$$failed"; exit 1; fi; \
	echo "pnr: every unit clean"

# Paths through each unit of PNR_UNITS from an input to an output without a flop, at the
# build that make pnr lays it out at. The SDC gives their ports budgets of their own.
PNR_SMALL_UNITS = $(shell sed -n 's/^BMB_SMALL_UNITS *= *//p' syn/config.mk)

.PHONY: port-paths
port-paths:
	@failed=""; \
	for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  build=default; \
	  case " $(PNR_SMALL_UNITS) " in *" $$unit "*) build=small ;; esac; \
	  syn/port_paths.sh $(RTL) $(BUILD)/port_paths $$unit $$build || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "port-paths: FAILED:$$failed"; exit 1; fi

# Gate-level reset check of each laid-out unit: the routed netlist from make pnr in Icarus,
# from an all-X state through reset, with the platform's cell models and the testbench's
# SRAM models
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)

.PHONY: gate-reset
gate-reset:
	@failed=""; \
	for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(PYTHON) syn/gate_reset.py --unit $$unit --out $(BUILD)/gate_reset/$$unit \
	    --netlist $(BUILD)/pnr/$$unit/flow/results/asap7/$$unit/base/6_final.v \
	    --cells $(or $(GATE_CELLS),no-cell-models) \
	    --models dv/models/fakeram7_2048x39.sv dv/models/fakeram7_128x64.sv \
	    --include dv/models || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate-reset: FAILED:$$failed"; exit 1; fi

# Gate-level runs of the whole block on the netlist of make synth (outside CI): top-level
# tests in Verilator (GATE_TESTS, with the testbench's gate build, BMB_GATE) and the reset
# check in Icarus, which must leave every control output known. SYNTH_BUILD=small runs
# both on the small build's netlist.
GATE_NETLIST ?= $(SYNTH_DIR)/flow/results/asap7/bmb_tcspc/base/1_2_yosys.v
GATE_BUILD    = $(if $(filter small,$(SYNTH_BUILD)),1,0)
GATE_TESTS   ?= smoke
GATE_JOBS    ?= 2
GATE_OPT     ?= -O1
GATE_FLAGS   ?=
GATE_CONTROL := m_axi_awvalid_o m_axi_wvalid_o m_axi_bready_o pready_o pslverr_o irq_o

GATE_SIM = VERILATOR=$(VERILATOR) PYTHON=$(PYTHON) JOBS=$(GATE_JOBS) OPT=$(GATE_OPT) \
           FLAGS="$(GATE_FLAGS)" SEED=$(TB_TOP_SEED) syn/gate_sim.sh

.PHONY: gate-sim gate-sim-rtl gate-reset-top
gate-sim:
	BUILD_NUMBER=$(GATE_BUILD) $(GATE_SIM) $(GATE_NETLIST) $(BUILD)/gate_sim$(SYNTH_SUFFIX) \
	  $(GATE_TESTS)

# The same gate build of the testbench on the RTL, for comparison
gate-sim-rtl:
	BUILD_NUMBER=$(GATE_BUILD) $(GATE_SIM) $(RTL) $(BUILD)/gate_sim_rtl$(SYNTH_SUFFIX) \
	  $(GATE_TESTS)

gate-reset-top:
	$(PYTHON) syn/gate_reset.py --unit bmb_tcspc --netlist $(GATE_NETLIST) \
	  --cells $(or $(GATE_CELLS),no-cell-models) \
	  --models dv/models/fakeram7_2048x39.sv dv/models/fakeram7_128x64.sv --include dv/models \
	  --require $(GATE_CONTROL) --out $(BUILD)/gate_reset/bmb_tcspc$(SYNTH_SUFFIX)
