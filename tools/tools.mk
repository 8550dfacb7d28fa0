# commands of the team's synthesis, simulation and equivalence tools

SIM := poppy sim
# every test starts the design from a random two-state value in each register, drawn from the
# line's own --seed (random:S would draw it from S whatever the seed)
SIM_FLAGS := --two-state=random --two-state-module agr_router --two-state-module agr_link \
	--two-state-module agr_drain --two-state-module agr_link_map --two-state-module agr_table_compute \
	--two-state-module agr_table_traverse --two-state-module agr_table_queue
# A failing run ends at its twentieth error, because some mutants repeat one assertion failure
# every cycle and wrote logs of several hundred megabytes.
SIM_FLAGS += --stop-after-errors 20
# threads of one simulation, the count is given by dv/run_tests.sh
SIM_THREADS := --threads
SIM_ELAB := poppy elab

SYNTH := gatesyn
ELAB_FLAGS := --rules chip --no-latches --ours syn/agr_macros.v --empty-blackboxes

ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS := $(foreach macro,$(RAM_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# elaboration check of the whole design: no latch, loop, undriven or multiply driven net
define elab_recipe
	$(SYNTH) lint --top $(TOP) $(ELAB_FLAGS) -F rtl/agr_router.f
endef

# full-size synthesis at the slow corner, with the worst endpoints of each unit instance
SYNTH_UNIT_CELLS := u_reconfig u_table_mgr u_switch u_inject u_drain u_eject u_csr u_link_map \
	u_table_compute u_proto_select g_port.*u_link g_port.*u_input
define synth_recipe
	mkdir -p $(SYNTH_DIR)
	SYNTH_TOP=$(TOP) SYNTH_OUT=$(SYNTH_DIR) SYNTH_SDC=syn/agr_router.sdc SYNTH_KEEP="$(PNR_UNITS)" \
	SYNTH_UNIT_CELLS="$(SYNTH_UNIT_CELLS)" \
	SYNTH_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" SYNTH_LIST=rtl/agr_router.f \
	$(SYNTH) tools/synth.tcl > $(SYNTH_DIR)/synth.log 2>&1 || { tail -30 $(SYNTH_DIR)/synth.log; exit 1; }
	grep -A12 -i "worst" $(SYNTH_DIR)/synth.log | head -40
endef

# port budgets of every unit from flat timing of the synthesized router, which the layout tool
# does in under a minute
define budgets_recipe
	rm -rf $(BUDGET_DIR)
	mkdir -p $(BUDGET_DIR)
	BUDGET_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" BUDGET_NETLIST=$(SYNTH_DIR)/$(TOP).v \
	BUDGET_TOP=$(TOP) BUDGET_SDC=syn/agr_router.sdc BUDGET_OUT=$(BUDGET_DIR) BUDGET_UNITS="$(PNR_UNITS)" \
	$(LAYPNR) -exit syn/port_budgets.tcl > $(BUDGET_DIR)/run.log 2>&1 || { tail -20 $(BUDGET_DIR)/run.log; exit 1; }
	grep "^unit pins budgeted" $(BUDGET_DIR)/run.log
	mv $(BUDGET_DIR)/run.log $(BUDGET_DIR)/budgets.log
endef

TEAM_TOOLS := poppy gatesyn

# gate-level simulation of the synthesized netlist, from unknown register values, with the
# kit's rvt cell models and no timing
ASAP7_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS := \
	$(ASAP7_CELL_DIR)/asap7sc7p5t_AO_RVT_TT_201020.v \
	$(ASAP7_CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	$(ASAP7_CELL_DIR)/asap7sc7p5t_OA_RVT_TT_201020.v \
	$(ASAP7_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
	$(ASAP7_CELL_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
	$(ASAP7_CELL_DIR)/empty.v
GATE_SIM := poppy sim
GATE_SIM_FLAGS := -nospecify --threads 4

define gatesim_recipe
	SIM="$(GATE_SIM)" GATE_SIM_FLAGS="$(GATE_SIM_FLAGS)" GATE_MODELS="$(ASAP7_CELL_MODELS)" \
	GATE_NETLIST=$(SYNTH_DIR)/$(TOP).v GATE_DIR=$(GATE_DIR) dv/gate/run.sh dv/gate/gate.list
endef

# layout of one unit: synthesis, then the open flow on laypnr, then eqcheck of the routed netlist.
# the flow runs its stages in order, whatever -j and -k make pnr got.
LAYPNR := laypnr
EQCHECK := eqcheck
PNR_CORES ?= 4
EQCHECK_WALL_S ?= 1800
comma := ,
empty :=
space := $(empty) $(empty)
PNR_LIB_LIST := $(subst $(space),$(comma)$(space),$(strip $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)))
pnr_flow = PORT_BUDGETS=$(CURDIR)/$(BUDGET_DIR)/$(1).tcl $(MAKE) -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(1) \
	WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(1)/flow OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
	NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/$(1)/synth/$(1).v
pnr_results = $(CURDIR)/$(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base

define pnr_recipe
	rm -rf $(PNR_DIR)/$(1)
	mkdir -p $(PNR_DIR)/$(1)/synth $(PNR_DIR)/$(1)/eq/in
	SYNTH_TOP=$(1) SYNTH_OUT=$(PNR_DIR)/$(1)/synth SYNTH_SDC=syn/agr_router.sdc PORT_BUDGETS=$(CURDIR)/$(BUDGET_DIR)/$(1).tcl \
	SYNTH_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" SYNTH_LIST=$(RTL_LIST) \
	SYNTH_THREADS=$(PNR_CORES) SYNTH_STAGES=$(PNR_DIR)/$(1)/eq/in/stages \
	$(SYNTH) tools/synth.tcl > $(PNR_DIR)/$(1)/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$(1)/synth/synth.log; exit 1; }
	# gatesyn only warns of a constraint that fails (SDC-002), so a budget it could not read stops here
	! grep 'SDC-002' $(PNR_DIR)/$(1)/synth/synth.log
	$(call pnr_flow,$(1)) synth > $(PNR_DIR)/$(1)/flow.log 2>&1 || { tail -20 $(PNR_DIR)/$(1)/flow.log; exit 1; }
	$(call pnr_flow,$(1)) -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc \
	  finish >> $(PNR_DIR)/$(1)/flow.log 2>&1 || { tail -20 $(PNR_DIR)/$(1)/flow.log; exit 1; }
	$(call equivalence_recipe,$(1))
endef

# the reference is the unit's rtl with the macros as boxes, compared at their pins. where the
# reference holds x (a read past the end of an array that is not a power of two deep, or the
# data of a register ram in a cycle without a read), any value of the netlist passes there
define equivalence_recipe
	$(SYNTH) ref --top $(1) $(addprefix --lib ,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) -o $(PNR_DIR)/$(1)/eq/in/ref.v \
	  --findings $(PNR_DIR)/$(1)/eq/in/ref.findings -F $(RTL_LIST) > $(PNR_DIR)/$(1)/eq/ref.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$(1)/eq/ref.log; exit 1; }
	cp $(call pnr_results,$(1))/6_final.v $(PNR_DIR)/$(1)/eq/in/net.v
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(1)'" \
	  "verilog_design2_top: '$(1)'" \
	  "liberty_files: [$(PNR_LIB_LIST)]" \
	  "mode: replace" \
	  "golden_x: $$(grep -q '^x ' $(PNR_DIR)/$(1)/eq/in/ref.findings && echo dont_care || echo free)" \
	  "coarse_cells: true" \
	  "clock: ['clk_i']" \
	  "hints: ['in/stages']" \
	  "report_json: 'eqcheck.json'" \
	  "budget_wall_s: $(EQCHECK_WALL_S)" \
	  "threads: $(PNR_CORES)" > $(PNR_DIR)/$(1)/eq/job.yaml
	cd $(PNR_DIR)/$(1)/eq && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; echo "$(1) equivalence exit $$status" | tee result.txt; tail -3 eqcheck.log; exit $$status
endef
