# Synthesis, layout and equivalence recipes

# The block's targets name its layout configuration (LAYOUT_CONFIG), its reset
# bench (GATE_RESET_TB) and its top-level test (GATE_TOP_SRC, GATE_TOP_INCLUDES,
# GATE_TOP_ARGS)

SYNTH_DIR := $(BUILD)/syn
SYNTH_NETLIST := $(SYNTH_DIR)/$(TOP).v
LAYOUT_DIR := $(SYNTH_DIR)/layout
LAYOUT_RESULTS := $(LAYOUT_DIR)/results/asap7/$(TOP)/base
LAYOUT_REPORTS := $(LAYOUT_DIR)/reports/asap7/$(TOP)/base
EQUIV_DIR := $(SYNTH_DIR)/equiv
GATE_DIR := $(SYNTH_DIR)/gate

# Slow-corner cells, macros last
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_SS_LIBS = $(addprefix $(ASAP7_DIR)/lib/NLDM/, \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	fakeram7_256x32.lib fakeram7_64x28.lib fakeram7_64x25.lib)
MACRO_MODELS = $(shell cat dv/models/models.f)
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v

# Synthesis
SYNTH_RUN = @mkdir -p $(SYNTH_DIR) && \
	SYNTH_TOP=$(TOP) SYNTH_RESET=i_rst_n SYNTH_SOURCES="$(RTL_F) syn/macros.v" \
	SYNTH_SDC=syn/$(TOP).sdc SYNTH_LIBS="$(ASAP7_SS_LIBS)" \
	SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" \
	SYNTH_OUT=$(SYNTH_DIR) SYNTH_THREADS=$(JOBS) \
	$(SYNTH) tools/synth.tcl

# Layout under the OpenROAD flow scripts, with the router in place of OpenROAD
PNR_EXE = $(shell command -v $(PNR))
LAYOUT_CORES ?= $(JOBS)
LAYOUT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/$(LAYOUT_CONFIG) WORK_HOME=$(CURDIR)/$(LAYOUT_DIR) \
	OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_NETLIST) \
	NUM_CORES=$(LAYOUT_CORES)
LAYOUT_RUN = test -x "$(PNR_EXE)" || { echo "pnr: $(PNR) not found"; exit 1; }; \
	rm -rf $(LAYOUT_DIR) && mkdir -p $(LAYOUT_DIR) && \
	echo "pnr: layout in $(LAYOUT_DIR), log in $(LAYOUT_DIR)/flow.log" && \
	$(LAYOUT_FLOW) > $(LAYOUT_DIR)/flow.log 2>&1 || { tail -30 $(LAYOUT_DIR)/flow.log; exit 1; }; \
	cat $(LAYOUT_REPORTS)/signoff.rpt && grep -q '^signoff: pass' $(LAYOUT_REPORTS)/signoff.rpt

# Equivalence of the routed netlist with the RTL
comma := ,
space := $(subst ,, )
EQUIV_LIBS = $(subst $(space),$(comma)$(space),$(strip $(ASAP7_SS_LIBS)))
EQUIV_BUDGET ?= 1800
EQUIV_RUN = rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)/in && \
	cp $(LAYOUT_RESULTS)/6_final.v $(EQUIV_DIR)/in/$(TOP).v && cp -r $(SYNTH_DIR)/stages $(EQUIV_DIR)/in/stages && \
	$(SYNTH) ref --top $(TOP) --empty-blackboxes -o $(EQUIV_DIR)/in/ref.v \
		--findings $(EQUIV_DIR)/in/ref.found -f $(RTL_F) syn/macros.v && \
	sed -e 's|@TOP@|$(TOP)|g' -e 's|@LIBS@|$(EQUIV_LIBS)|' -e 's|@BUDGET@|$(EQUIV_BUDGET)|' \
		tools/equiv.yaml > $(EQUIV_DIR)/job.yaml && \
	echo "pnr: equivalence of the routed netlist, log in $(EQUIV_DIR)/equiv.log" && \
	(cd $(EQUIV_DIR) && $(EQUIV) --config job.yaml > equiv.log 2>&1); \
	status=$$?; grep -h 'Verdict' $(EQUIV_DIR)/equiv.log; exit $$status

# Synthesized netlist from unknown state through reset
GATE_RESET_RUN = mkdir -p $(GATE_DIR) && cd $(GATE_DIR) && \
	$(SIM_SV) -nospecify --top $(basename $(notdir $(GATE_RESET_TB))) $(CURDIR)/$(GATE_RESET_TB) \
		$(CURDIR)/$(SYNTH_NETLIST) $(addprefix $(CURDIR)/,$(MACRO_MODELS)) $(ASAP7_CELL_MODELS)

# One top-level test on the synthesized netlist
GATE_TOP_RUN = echo "pnr: top-level test on the synthesized netlist" && mkdir -p $(GATE_DIR)/top && \
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
		--x-initial unique --x-assign unique \
		-CFLAGS "$(CXXOPT) -std=c++17 $(addprefix -I$(CURDIR)/,$(GATE_TOP_INCLUDES))" \
		-LDFLAGS "$(CURDIR)/$(MODEL_LIB)" \
		--top-module $(TOP) --Mdir $(GATE_DIR)/top -o V$(TOP) \
		$(SYNTH_NETLIST) $(MACRO_MODELS) $(ASAP7_CELL_MODELS) $(GATE_TOP_SRC) \
		> $(GATE_DIR)/top/build.log 2>&1 || { tail -20 $(GATE_DIR)/top/build.log; exit 1; }; \
	$(GATE_DIR)/top/V$(TOP) +verilator+rand+reset+2 +verilator+seed+5 $(GATE_TOP_ARGS)
