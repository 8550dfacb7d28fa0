TOP := agr_router
BUILD := build
SYNTH_DIR := $(BUILD)/synth
GATE_DIR := $(BUILD)/gate
RAM_MACROS := fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64
FLOW_HOME ?= /opt/orfs/flow
PNR_DIR := $(BUILD)/pnr
BUDGET_DIR := $(BUILD)/budgets
PNR_UNITS := agr_link agr_input_unit agr_switch agr_inject agr_eject agr_reconfig agr_drain \
	agr_table_mgr agr_csr agr_reset_sync agr_link_map agr_table_compute agr_proto_select
UNIT ?= $(PNR_UNITS)

include tools/tools.mk

RTL_LIST := rtl/agr_router.f
MODEL_DIR := dv/model
CFLAGS_MODEL := -std=c99 -O2 -Wall -Wextra -Werror
export SIM SIM_FLAGS SIM_THREADS SIM_ELAB

.PHONY: all lint test elab model synth budgets gatesim pnr model-test mutants coverage formal tools-check clean \
	regress-net

all: lint test elab

# verilator and slang on the shipped build
lint:
	verilator --lint-only -Wall lint/verilator.vlt -F $(RTL_LIST) --top-module $(TOP)
	# defaults are kept on fully decoded case statements so that an unknown select has a known result
	slang --top $(TOP) -F $(RTL_LIST) -Wextra -Wno-case-redundant-default -Werror --error-limit=0

# reference model and register header self-tests, then every bench test of the regression list
test: model-test
	TEST_DIR=$(BUILD)/test dv/run_tests.sh dv/tests/cases/regression.list

# random network runs on SEEDS seeds from FIRST_SEED, each drawing its table source, and the
# network lines of dv/tests/cases/regress_net.list, outside ci
SEEDS ?= 40
FIRST_SEED ?= 101
regress-net: model-test
	mkdir -p $(BUILD)/regress-net
	{ grep -v -E '^\s*(#|$$)' dv/tests/cases/regress_net.list; \
	  for seed in $$(seq $(FIRST_SEED) $$(($(FIRST_SEED) + $(SEEDS) - 1))); do \
	    echo "agr_tb_net random $$seed"; \
	  done; } | awk '!seen[$$0]++' > $(BUILD)/regress-net/random.list
	TEST_DIR=$(BUILD)/regress-net NET_JOBS=$${NET_JOBS:-2} dv/run_tests.sh $(BUILD)/regress-net/random.list

model-test:
	mkdir -p $(BUILD)/model
	$(CC) $(CFLAGS_MODEL) -o $(BUILD)/model/agr_model_test $(MODEL_DIR)/agr_model_test.c $(MODEL_DIR)/agr_model.c -lm
	$(BUILD)/model/agr_model_test
	$(CC) $(CFLAGS_MODEL) -pedantic -Isw/include -o $(BUILD)/model/agr_regs_test $(MODEL_DIR)/agr_regs_test.c
	$(BUILD)/model/agr_regs_test

elab:
	$(elab_recipe)

# one-line faults of dv/mutants/mutants.tsv, each applied to a copy and run against its test
mutants:
	MUTANT_DIR=$(BUILD)/mutants dv/mutants/run.sh dv/mutants/mutants.tsv

# line and branch coverage of the regression benches in verilator, per unit, and the cover points
coverage:
	COVERAGE_DIR=$(BUILD)/coverage COVERAGE_ENFORCE="--enforce --enforce-points" dv/coverage/run.sh dv/tests/cases/regression.list

# symbiyosys proofs, one per file of dv/formal, FORMAL_JOBS at a time. An unbounded proof runs
# its base case and induction as two processes, so the default is half the cores. The longest
# jobs start first (FORMAL_FIRST, about 55 to 130 s each on eight cores).
FORMAL_JOBS ?= $(shell n=$$(( $$(nproc) / 2 )); echo $$(( n > 0 ? n : 1 )))
FORMAL_FIRST := agr_switch agr_record agr_input_buffer_order agr_record_map agr_record_busy \
	agr_drain_order agr_record_pending

formal:
	mkdir -p $(BUILD)/formal
	rm -f $(BUILD)/formal/*.result
	ls dv/formal/*.sby | awk -v first="$(FORMAL_FIRST)" \
	  'BEGIN { count = split(first, name, " "); for (i = 1; i <= count; i++) rank["dv/formal/" name[i] ".sby"] = i } \
	   { print (($$0 in rank) ? rank[$$0] : count + 1), $$0 }' | sort -n -s -k1,1 | cut -d' ' -f2 | \
	  xargs -n 1 -P $(FORMAL_JOBS) sh -c '\
	  name=$$(basename $$0 .sby); start=$$(date +%s); \
	  (cd dv/formal && timeout 1200 sby -f -d $(CURDIR)/$(BUILD)/formal/$$name $$name.sby) \
	    > $(BUILD)/formal/$$name.log 2>&1; \
	  result=$$(grep -o "DONE ([A-Z]*" $(BUILD)/formal/$$name.log | tail -1 | cut -c7-); \
	  echo "$$name: $${result:-ERROR} ($$(( $$(date +%s) - start )) s)" | tee $(BUILD)/formal/$$name.result'
	@test $$(ls dv/formal/*.sby | wc -l) -eq $$(cat $(BUILD)/formal/*.result | wc -l)
	@status=0; for result in $(BUILD)/formal/*.result; do \
	  name=$$(basename $$result .result); \
	  grep -q ": PASS " $$result && continue; \
	  if grep -q "^$$name " dv/formal/known.txt; then echo "$$name: known failure, not counted"; \
	  else echo "$$name: failed"; status=1; fi; \
	done; exit $$status

# rumur models of the link replay and the flood, outside ci
model:
	mkdir -p $(BUILD)/murphi
	rumur dv/murphi/agr_link_replay.m -o $(BUILD)/murphi/agr_link_replay.c
	$(CC) -O2 -mcx16 -o $(BUILD)/murphi/agr_link_replay $(BUILD)/murphi/agr_link_replay.c -lpthread
	timeout 300 $(BUILD)/murphi/agr_link_replay
	sh dv/murphi/run_flood.sh $(BUILD)/murphi/flood

synth:
	$(synth_recipe)
	$(MAKE) --no-print-directory budgets

$(SYNTH_DIR)/$(TOP).v:
	$(synth_recipe)

# port budgets of every unit, read by the constraints of each unit layout
budgets: $(BUDGET_DIR)/budgets.log

$(BUDGET_DIR)/budgets.log: $(SYNTH_DIR)/$(TOP).v syn/port_budgets.tcl syn/agr_router.sdc
	@stale=$$(find rtl syn/agr_router.sdc -type f -newer $(SYNTH_DIR)/$(TOP).v | head -1); \
	  [ -z "$$stale" ] || { echo "$(SYNTH_DIR)/$(TOP).v is older than $$stale, run make synth again" >&2; exit 1; }
	$(budgets_recipe)

# gate-level tests of the netlist of make synth, outside ci
gatesim:
	$(gatesim_recipe)

# layout of each unit of UNIT from syn/config.mk, syn/agr_router.sdc and the port budgets,
# outside ci, then the table of the layout reports, which is written even when a unit fails
pnr: budgets
	mkdir -p $(PNR_DIR)
	status=0; \
	$(MAKE) -k $(addprefix pnr-,$(UNIT)) || status=1; \
	python3 syn/pnr_report.py $(PNR_DIR) $(UNIT) > $(PNR_DIR)/table.txt || status=1; \
	cat $(PNR_DIR)/table.txt; \
	exit $$status

pnr-%: $(BUDGET_DIR)/budgets.log
	$(call pnr_recipe,$*)

# the equivalence check of a unit already laid out
equivalence-%:
	$(call equivalence_recipe,$*)

tools-check:
	for tool in verilator slang sby yosys python3 $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed" >&2; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)
