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
# on the shipped RTL without these waivers.
SIM_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
	--x-assign unique --x-initial unique -O2 --build-jobs $(JOBS)
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNITS := $(sort $(patsubst dv/unit/%/,%,$(dir $(wildcard dv/unit/*/tb_*.sv))))

.PHONY: all lint test elab unit unit-tests py-tests top-tests mutants clean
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

# UNIT TESTS
unit:
	@$(MAKE) --no-print-directory $(BUILD)/unit/$(UNIT)/pass

$(BUILD)/unit/%/pass: FORCE
	@mkdir -p $(BUILD)/unit/$*
	@$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/unit/$*/obj --top-module tb_$* -o sim \
	  $$(cat dv/unit/$*/rtl.f dv/unit/$*/files.f 2>/dev/null | grep -vx dv/unit/$*/tb_$*.sv) dv/unit/$*/tb_$*.sv \
	  > $(BUILD)/unit/$*/build.log 2>&1 || { echo "FAIL build tb_$*"; tail -20 $(BUILD)/unit/$*/build.log; exit 1; }
	@cd $(BUILD)/unit/$* && ./obj/sim $(RUN_FLAGS) > run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS tb_$*" run.log; then echo "PASS tb_$*"; touch pass; \
	  else echo "FAIL tb_$* (exit $$rc)"; tail -20 run.log; exit 1; fi

FORCE:

unit-tests:
	@rm -f $(BUILD)/unit/*/pass
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix $(BUILD)/unit/,$(addsuffix /pass,$(UNITS))) || true
	@pass=0; fail=0; for u in $(UNITS); do \
	  if [ -f $(BUILD)/unit/$$u/pass ]; then pass=$$((pass+1)); else fail=$$((fail+1)); echo "failed: tb_$$u"; fi; \
	done; echo "unit: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# PYTHON CHECKS
py-tests:
	@$(PYTHON) dv/scripts/check_regs_header.py
	@$(PYTHON) dv/tests/test_tables.py
	@$(PYTHON) dv/tests/test_model.py

# TOP-LEVEL TESTS
TOP_NEEDS ?= enc
top-tests:
	@$(PYTHON) dv/scripts/run_top.py --build $(BUILD)/top --needs $(TOP_NEEDS) --seed $(SEED) \
	  --verilator-flags "$(SIM_FLAGS)" --run-flags "+verilator+rand+reset+2"

test: unit-tests py-tests top-tests

# MUTANTS
mutants:
	@$(PYTHON) dv/mutants/run.py --work $(abspath $(BUILD))/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
