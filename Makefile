# Prehnite-FEC build and test entry points
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
export TMPDIR := /tmp

BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
SEED ?= 1

RTL_F := rtl/pfc.f
TOPS := pfc_top pfc_top_layout
# Simulation builds of testbenches waive the unused and file-name warnings,
# because testbench code exercises parts of every struct. make lint runs -Wall
# on the shipped RTL without these waivers. The generated files are compiled
# one by one, because Verilator's grouping of them into JOBS larger files left
# one group of the default build compiling for more than half an hour. Model
# functions are split at 3,000 statements, because gcc time grows faster than
# function size and the unsplit default build had files of single functions
# that took over ten minutes each.
SIM_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
	--x-assign unique --x-initial unique -O2 --build-jobs $(JOBS) --output-groups 0 --output-split-cfuncs 3000
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Unit and top-level tests are built with line and branch coverage, and every
# run leaves its coverage.dat for make coverage-report. COVERAGE=0 builds them
# plain, which is quicker for a single unit.
COVERAGE ?= 1
TEST_FLAGS := $(SIM_FLAGS) $(if $(filter 1,$(COVERAGE)),--coverage-line dv/coverage/testbench.vlt)
COVER_FILE = +verilator+coverage+file+coverage.dat

UNITS := $(sort $(patsubst dv/unit/%/,%,$(dir $(wildcard dv/unit/*/tb_*.sv))))

.PHONY: all lint test elab unit unit-seeds unit-tests known-units py-tests top-tests coverage coverage-report sweep regress formal formal-banks formal-dproc formal-deep formal-queues synth synth-layout mutants mutant-proofs clean
all: lint test elab

# LINT
lint:
	@for top in $(TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $$top; \
	  echo "lint: slang $$top"; \
	  slang -q -f $(RTL_F) --top $$top; \
	done

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(TOPS); do \
	  echo "elab: yosys $$top"; \
	  yosys -q -l $(BUILD)/elab/$$top.log -p "read_slang --ignore-assertions -f $(RTL_F) --top $$top; hierarchy -top $$top; proc; opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" \
	    > /dev/null || { tail -40 $(BUILD)/elab/$$top.log; exit 1; }; \
	done
	@echo "elab: port cones pfc_top_layout"
	@yosys -q -l $(BUILD)/elab/port_cones.log -p "read_slang --ignore-assertions -f $(RTL_F) --top pfc_top_layout; hierarchy -top pfc_top_layout; proc; flatten; opt_clean; $(PORT_CONE_CHECKS)" \
	  > /dev/null || { tail -20 $(BUILD)/elab/port_cones.log; exit 1; }
	@echo "elab: descriptor head cone pfc_rmrx"
	@yosys -q -l $(BUILD)/elab/head_cone.log syn/head_cone.ys \
	  > /dev/null || { tail -20 $(BUILD)/elab/head_cone.log; exit 1; }

# Encoder-path stream outputs and the AXI4-Lite response channels must come
# straight from flops. The stream nets are taken before the static test-path
# muxes of pfc_bist, which follow them up to the ports. Each net must exist,
# so a renamed net fails the check. The AXI4-Lite readies keep their AND with
# rst_n and are not listed.
REGISTERED_NETS := tx_info_tready tx_coded_tvalid tx_coded_tlast tx_coded_tdata tx_coded_tuser \
	s_axil_bvalid s_axil_bresp s_axil_rvalid s_axil_rresp s_axil_rdata
FLOP_TYPES := \$$dff,\$$adff,\$$aldff,\$$dffsr,\$$dffe,\$$adffe,\$$aldffe,\$$dffsre,\$$sdff,\$$sdffe,\$$sdffce
PORT_CONE_CHECKS := $(foreach net,$(REGISTERED_NETS),select -assert-count 1 w:u_top.$(net); select -assert-none w:u_top.$(net) %ci*:-$(FLOP_TYPES) t:* %i;)

# UNIT TESTS
# Most unit benches run for a few CPU seconds, so their model code is compiled
# at -O0, which takes about half the CPU of Verilator's -Os. The noise
# generator, whose bench also serves the SciPy checks, runs long enough to
# keep -Os. tb_pfc_rmrx stays at -O0 on all its seeds, because its directed
# runs expand to over 100 MB of C++, and compiling that at -Os costs far more
# than the seeds gain.
# UNIT_OPT_ALL=-O0 builds every bench at -O0, which the mutant runs use,
# because a mutant build is used for few runs.
UNIT_OPT_ALL ?=
UNIT_OPT = $(if $(UNIT_OPT_ALL),-MAKEFLAGS OPT_FAST=$(UNIT_OPT_ALL),$(if $(filter pfc_gng,$*),,-MAKEFLAGS OPT_FAST=-O0))

# Scenarios of a unit testbench listed in dv/tests/known_issues.txt as
# unit:<unit>:<scenario> are run on every seed and reported, and their errors
# do not fail the run.
unit_known = $(shell sed -n 's/^unit:$(1):\([a-z][a-z0-9_]*\) .*/\1/p' dv/tests/known_issues.txt | paste -sd, -)

unit:
	@$(MAKE) --no-print-directory $(BUILD)/unit/$(UNIT)/pass

$(BUILD)/unit/%/pass: FORCE
	@mkdir -p $(BUILD)/unit/$*
	@rm -f $(BUILD)/unit/$*/coverage.dat
	@$(VERILATOR) $(TEST_FLAGS) $(UNIT_OPT) -Mdir $(BUILD)/unit/$*/obj --top-module tb_$* -o sim \
	  $$(cat dv/unit/$*/rtl.f dv/unit/$*/files.f 2>/dev/null | grep -vx dv/unit/$*/tb_$*.sv) dv/unit/$*/tb_$*.sv \
	  > $(BUILD)/unit/$*/build.log 2>&1 || { echo "FAIL build tb_$*"; tail -20 $(BUILD)/unit/$*/build.log; exit 1; }
	@cd $(BUILD)/unit/$* && { ./obj/sim $(RUN_FLAGS) $(COVER_FILE) +KNOWN=$(call unit_known,$*) > run.log 2>&1 && rc=0 || rc=$$?; }; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS tb_$*" run.log; then echo "PASS tb_$*"; grep "^KNOWN \|listed as a known issue" run.log || true; touch pass; \
	  else echo "FAIL tb_$* (exit $$rc)"; tail -20 run.log; exit 1; fi

FORCE:

# Units that also run on further seeds: the unit name and the seed count.
# SEED_STOP=1 ends the loop at the first failing seed, which is all that a
# mutant run needs.
UNIT_SEEDS := pfc_rmrx:64
SEED_STOP ?=

$(BUILD)/unit/%/seeds: $(BUILD)/unit/%/pass
	@count=$$(echo "$(UNIT_SEEDS)" | tr ' ' '\n' | grep "^$*:" | cut -d: -f2); \
	  known=$$({ grep "^unit:$*:" dv/tests/known_issues.txt || true; } | cut -d: -f3 | cut -d' ' -f1 | tr '\n' ' '); \
	  fail=0; for seed in $$(seq 2 $$count); do \
	    case " $$known " in *" $$seed "*) continue;; esac; \
	    dir=$(BUILD)/unit/$*/seed$$seed; mkdir -p $$dir; rm -f $$dir/coverage.dat; \
	    if ! (cd $$dir && ../obj/sim +verilator+rand+reset+2 +verilator+seed+$$seed +SEED=$$seed $(COVER_FILE) \
	           +KNOWN=$(call unit_known,$*) > run.log 2>&1) \
	       || ! grep -q "^PASS tb_$*" $$dir/run.log; then echo "FAIL tb_$* seed $$seed"; fail=$$((fail+1)); \
	      if [ -n "$(SEED_STOP)" ]; then break; fi; fi; \
	  done; \
	  if [ $$fail -eq 0 ]; then echo "PASS tb_$* seeds 2 to $$count"; touch $@; else exit 1; fi

SEED_UNITS := $(foreach entry,$(UNIT_SEEDS),$(firstword $(subst :, ,$(entry))))

# The benches with the longest builds and runs start first
UNIT_FIRST := $(SEED_UNITS) pfc_gng pfc_dec_core pfc_dproc pfc_bist

unit-tests:
	@rm -f $(BUILD)/unit/*/pass $(BUILD)/unit/*/seeds
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix $(BUILD)/unit/,$(addsuffix /pass,$(filter $(UNITS),$(UNIT_FIRST)) $(filter-out $(UNIT_FIRST),$(UNITS)))) \
	  $(addprefix $(BUILD)/unit/,$(addsuffix /seeds,$(SEED_UNITS))) || true
	@pass=0; fail=0; for u in $(UNITS); do \
	  if [ -f $(BUILD)/unit/$$u/pass ]; then pass=$$((pass+1)); else fail=$$((fail+1)); echo "failed: tb_$$u"; fi; \
	done; for u in $(SEED_UNITS); do \
	  if [ ! -f $(BUILD)/unit/$$u/seeds ]; then fail=$$((fail+1)); echo "failed: tb_$$u on further seeds"; fi; \
	done; echo "unit: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# One unit with its further seeds, e.g. make unit-seeds UNIT=pfc_rmrx
unit-seeds:
	@rm -f $(BUILD)/unit/$(UNIT)/seeds
	@$(MAKE) --no-print-directory $(BUILD)/unit/$(UNIT)/seeds

# Unit runs on further seeds that are listed as known issues: reported, never fatal
known-units: unit-tests
	@{ grep '^unit:' dv/tests/known_issues.txt || true; } | while read -r name reason; do \
	  unit=$$(echo $$name | cut -d: -f2); seed=$$(echo $$name | cut -d: -f3); \
	  case $$seed in *[!0-9]*) continue;; esac; \
	  dir=$(BUILD)/unit/$$unit/seed$$seed; mkdir -p $$dir; \
	  if (cd $$dir && ../obj/sim +verilator+rand+reset+2 +verilator+seed+$$seed +SEED=$$seed > run.log 2>&1) \
	     && grep -q "^PASS tb_$$unit" $$dir/run.log; \
	  then echo "PASS $$name (listed as a known issue; remove it from the list)"; \
	  else echo "KNOWN $$name: $$reason"; fi; \
	done

# PYTHON CHECKS
# The SciPy checks of the noise generator drive its unit bench. When
# unit-tests ran earlier in the same make call and the bench passed there,
# they take that build and run instead of making both again.
GNG_FROM_UNIT_TESTS = $(and $(filter unit-tests test coverage,$(MAKECMDGOALS)),$(wildcard $(BUILD)/unit/pfc_gng/pass))

py-tests:
	@$(PYTHON) dv/scripts/check_regs_header.py
	@$(PYTHON) dv/tests/test_tables.py
	@$(PYTHON) dv/tests/test_model.py
	@$(PYTHON) dv/model/accuracy.py --quick
	@$(PYTHON) dv/tests/test_bist_model.py
	$(if $(GNG_FROM_UNIT_TESTS),,@$(MAKE) --no-print-directory unit UNIT=pfc_gng)
	@rm -rf $(BUILD)/gng/coverage && mkdir -p $(BUILD)/gng/coverage
	@PFC_SIM=$(abspath $(BUILD)/unit/pfc_gng/obj/sim) PFC_COVER_DIR=$(abspath $(BUILD)/gng/coverage) \
	  $(PYTHON) dv/tests/test_gng.py --sim dv/coverage/sim_cover.sh --work $(BUILD)/gng

# TOP-LEVEL TESTS
# TOP_BUILDS limits the run to some builds, e.g. TOP_BUILDS="4,2,32,16 1,1,16,8".
TOP_NEEDS ?= enc,dec,bist
TOP_BUILDS ?=
top-tests:
	@rm -f $(BUILD)/top/results.tsv
	@$(PYTHON) dv/scripts/run_top.py --build $(BUILD)/top --needs $(TOP_NEEDS) --seed $(SEED) --jobs $(JOBS) \
	  $(if $(strip $(TOP_BUILDS)),--builds $(TOP_BUILDS)) --results $(BUILD)/top/results.tsv \
	  --verilator-flags "$(TEST_FLAGS)" --run-flags "+verilator+rand+reset+2"

test: unit-tests known-units py-tests top-tests

# BUILD SWEEP AND RANDOM REGRESSION (outside CI)
# Each takes JOBS simulations at a time and builds two configurations at a time.
SEEDS ?= 200
BUILD_PARALLEL ?= 2
sweep:
	@$(PYTHON) dv/scripts/run_top.py --build $(BUILD)/top --needs sweep --scenarios-only --seed $(SEED) --jobs $(JOBS) \
	  --build-parallel $(BUILD_PARALLEL) --verilator-flags "$(SIM_FLAGS)" --run-flags "+verilator+rand+reset+2"

regress:
	@$(PYTHON) dv/scripts/run_top.py --build $(BUILD)/regress --regress 1 $(SEEDS) --seed $(SEED) --jobs $(JOBS) \
	  --build-parallel $(BUILD_PARALLEL) --verilator-flags "$(SIM_FLAGS)" --run-flags "+verilator+rand+reset+2"

# FORMAL
# The bank proofs cover the controller into processor 0 and, by induction,
# every later processor. formal-deep adds a bounded check of two processors
# (depth 40), which stays outside CI.
formal: formal-banks formal-dproc formal-queues

formal-banks:
	@mkdir -p $(BUILD)/formal
	@sby -f --prefix $(BUILD)/formal/pfc_banks dv/formal/pfc_banks.sby prove > $(BUILD)/formal/prove.log 2>&1 \
	  && echo "formal: pfc_banks prove passed" || { tail -20 $(BUILD)/formal/prove.log; echo "formal: pfc_banks prove failed"; exit 1; }

# One processor with a free input word under the controller's guarantee,
# proved by k-induction. With the proof from the controller into processor 0
# it covers every processor of the chain.
formal-dproc:
	@mkdir -p $(BUILD)/formal
	@sby -f --prefix $(BUILD)/formal/pfc_dproc dv/formal/pfc_formal_dproc.sby prove > $(BUILD)/formal/dproc.log 2>&1 \
	  && echo "formal: pfc_dproc prove passed" || { tail -20 $(BUILD)/formal/dproc.log; echo "formal: pfc_dproc prove failed"; exit 1; }

formal-deep:
	@mkdir -p $(BUILD)/formal
	@sby -f --prefix $(BUILD)/formal/pfc_banks dv/formal/pfc_banks.sby bmc_two > $(BUILD)/formal/bmc_two.log 2>&1 \
	  && echo "formal: pfc_banks bmc_two passed" || { tail -20 $(BUILD)/formal/bmc_two.log; echo "formal: pfc_banks bmc_two failed"; exit 1; }

# Queue proofs: each task of dv/formal/pfc_queues.sby in its own directory,
# JOBS at a time. A task listed in dv/tests/known_issues.txt as
# formal:<task> is reported and does not fail the target.
QUEUE_TASKS := desc_q desc_q_entry desc_q_mod cmpl_q_enc cmpl_q_enc_record cmpl_q_dec cmpl_q_dec_record cmpl_q_race

formal-queues:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach task,$(QUEUE_TASKS),$(BUILD)/formal/queues_$(task).result) || true
	@fail=0; for task in $(QUEUE_TASKS); do \
	  reason=$$({ grep "^formal:$$task " dv/tests/known_issues.txt || true; } | cut -d' ' -f2-); \
	  if grep -qx PASS $(BUILD)/formal/queues_$$task.result 2>/dev/null; then \
	    if [ -n "$$reason" ]; then echo "PASS formal:$$task (listed as a known issue; remove it from the list)"; \
	    else echo "formal: pfc_queues $$task passed"; fi; \
	  elif [ -n "$$reason" ]; then echo "KNOWN formal:$$task: $$reason"; \
	  else tail -20 $(BUILD)/formal/queues_$$task.log; echo "formal: pfc_queues $$task failed"; fail=1; fi; \
	done; [ $$fail -eq 0 ]

$(BUILD)/formal/queues_%.result: FORCE
	@rm -f $@
	@sby -f -d $(BUILD)/formal/queues_$* dv/formal/pfc_queues.sby $* > $(BUILD)/formal/queues_$*.log 2>&1 \
	  && echo PASS > $@ || echo FAIL > $@

# SYNTHESIS (outside CI)
# Both builds keep the module hierarchy, so that each unit is mapped once and
# the cells are reported by unit. The layout build keeps only modules above 20,000 gates,
# because ABC asserts on pfc_len_mod mapped alone at that configuration.
synth:
	@syn/synth.sh pfc_top SYNTH_HIERARCHICAL=1

synth-layout:
	@syn/synth.sh pfc_top_layout SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=20000

# LAYOUT (outside CI)
# The layout build is placed and routed block by block, each block as its own
# top at the layout configuration, one run at a time. BLOCK picks one block and
# PNR_STEP=synth stops after synthesis. pnr-report prints the routed results.
# The flow runs OpenROAD with JOBS threads. A run of every block ends with the
# link check of pnr-link.
PNR_BLOCKS := pfc_dproc pfc_dec_head pfc_bist pfc_rmrx pfc_tbl pfc_sched pfc_enc pfc_rmtx pfc_dout pfc_time pfc_regs
BLOCK ?=
PNR_STEP ?= finish
.PHONY: pnr pnr-report pnr-link
pnr:
	@failed=""; for block in $(or $(BLOCK),$(PNR_BLOCKS)); do \
	  PNR_WORK=$(abspath $(BUILD))/pnr NUM_CORES=$(JOBS) syn/pnr/run.sh $$block $(PNR_STEP) || failed="$$failed $$block"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi
	@$(PYTHON) syn/pnr/report.py --work $(BUILD)/pnr $(if $(filter synth,$(PNR_STEP)),--synth) $(or $(BLOCK),$(PNR_BLOCKS))
	$(if $(BLOCK)$(filter synth,$(PNR_STEP)),,@$(PYTHON) syn/pnr/link.py --work $(BUILD)/pnr)

pnr-report:
	@$(PYTHON) syn/pnr/report.py --work $(BUILD)/pnr $(or $(BLOCK),$(PNR_BLOCKS))

# The processor links between the routed pfc_dec_head and pfc_dproc blocks,
# timed with both blocks' parasitics and clock trees in OpenSTA
pnr-link:
	@$(PYTHON) syn/pnr/link.py --work $(BUILD)/pnr

# Reset from unknown state of the make synth-layout netlist, in Icarus
.PHONY: gate-reset gate-scenario
gate-reset:
	@dv/gate/run.sh $(BUILD)/gate

# One scenario of the layout build on the same netlist, checked by the model
GATE_SCENARIO ?= small_dec_active
gate-scenario:
	@dv/gate/run.sh $(BUILD)/gate_scenario $(GATE_SCENARIO)

# MUTANTS
mutants:
	@COVERAGE=0 $(PYTHON) dv/mutants/run.py --work $(abspath $(BUILD))/mutants --jobs $(JOBS)

# Equivalence proofs of the surviving mutant rows (outside CI, about 33 CPU minutes):
# each command that dv/mutants/equivalent.tsv names, one after another. A proof
# that fails or does not decide fails the target.
mutant-proofs:
	@fail=0; while IFS= read -r command; do \
	  echo "mutant-proofs: $$command"; \
	  eval "$$command --work $(abspath $(BUILD))/equivalent" > /dev/null 2>&1 || { echo "mutant-proofs: failed: $$command"; fail=1; }; \
	done < <(tail -n +2 dv/mutants/equivalent.tsv | sed -e 's/.*proved by //' -e 's/ ([^()]*)$$//'); \
	[ $$fail -eq 0 ] && echo "mutant-proofs: every proof passed"

# COVERAGE
# Line and branch coverage of rtl/ from the runs of the last make test, with
# dv/coverage/exclusions.txt applied, and the cover points of the test plan.
coverage-report:
	@$(PYTHON) dv/coverage/run.py --build $(BUILD) --unit-seeds "$(UNIT_SEEDS)"

# The tests and the report in one call, as CI runs them
coverage: test
	@$(MAKE) --no-print-directory coverage-report

clean:
	rm -rf $(BUILD)
