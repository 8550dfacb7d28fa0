# commands of the team's synthesis, simulation and equivalence tools

SIM := poppy sim
# every test starts the design from a random two-state value in each register
SIM_FLAGS := --two-state=random:1 --two-state-module agr_router --two-state-module agr_link \
	--two-state-module agr_drain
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

# full-size synthesis at the slow corner
define synth_recipe
	mkdir -p $(SYNTH_DIR)
	SYNTH_TOP=$(TOP) SYNTH_OUT=$(SYNTH_DIR) SYNTH_SDC=syn/agr_router.sdc \
	SYNTH_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" SYNTH_LIST=rtl/agr_router.f \
	$(SYNTH) tools/synth.tcl > $(SYNTH_DIR)/synth.log 2>&1 || { tail -30 $(SYNTH_DIR)/synth.log; exit 1; }
	grep -A12 -i "worst" $(SYNTH_DIR)/synth.log | head -40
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
