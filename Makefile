TOP := agr_router
BUILD := build
SYNTH_DIR := $(BUILD)/synth
RAM_MACROS := fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64
FLOW_HOME ?= /opt/orfs/flow

include tools/tools.mk

RTL_LIST := rtl/agr_router.f
MODEL_DIR := dv/model
CFLAGS_MODEL := -std=c99 -O2 -Wall -Wextra -Werror
export SIM SIM_FLAGS SIM_ELAB

.PHONY: all lint test elab model synth model-test mutants tools-check clean

all: lint test elab

# verilator and slang on the shipped build
lint:
	verilator --lint-only -Wall lint/verilator.vlt -F $(RTL_LIST) --top-module $(TOP)
	# defaults are kept on fully decoded case statements so that an unknown select has a known result
	slang --top $(TOP) -F $(RTL_LIST) -Wextra -Wno-case-redundant-default -Werror --error-limit=0

# reference model self-test, then every bench test of the regression list
test: model-test
	TEST_DIR=$(BUILD)/test dv/run_tests.sh dv/tests/cases/regression.list

model-test:
	mkdir -p $(BUILD)/model
	$(CC) $(CFLAGS_MODEL) -o $(BUILD)/model/agr_model_test $(MODEL_DIR)/agr_model_test.c $(MODEL_DIR)/agr_model.c -lm
	$(BUILD)/model/agr_model_test

elab:
	$(elab_recipe)

# one-line faults of dv/mutants/mutants.tsv, each applied to a copy and run against its test
mutants:
	MUTANT_DIR=$(BUILD)/mutants dv/mutants/run.sh dv/mutants/mutants.tsv

# rumur models of the link replay and the flood, outside ci
model:
	mkdir -p $(BUILD)/murphi
	rumur dv/murphi/agr_link_replay.m -o $(BUILD)/murphi/agr_link_replay.c
	$(CC) -O2 -mcx16 -o $(BUILD)/murphi/agr_link_replay $(BUILD)/murphi/agr_link_replay.c -lpthread
	timeout 300 $(BUILD)/murphi/agr_link_replay
	sh dv/murphi/run_flood.sh $(BUILD)/murphi/flood

synth:
	$(synth_recipe)

tools-check:
	for tool in verilator slang $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed" >&2; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)
