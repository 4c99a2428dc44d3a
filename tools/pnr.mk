# unit layout
PNR_CORES ?= 2
PNR_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS := $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
  $(PNR_LIB_DIR)/asap7sc7p5t_$(group))
PNR_MACRO_LIBS := $(sort $(wildcard $(PNR_LIB_DIR)/fakeram7_*.lib $(PNR_LIB_DIR)/fakeregfile_*.lib))
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
PNR_ROUTER := $(shell command -v laypnr)

# synthesis at WC with the layout constraints, staged for the equivalence check
# (1 unit, 2 file list, 3 folder, 4 constraints, 5 extra sources)
PNR_SYNTH = mkdir -p $(3)/synth $(3)/eq && \
  gatesyn --top $(1) $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)) \
    $(foreach cell,$(PNR_DONT_USE),--dont-use '$(cell)') --sdc $(4) --same-polarity \
    --threads $(PNR_CORES) --stages $(3)/eq/stages --stat $(3)/synth/cells.rpt \
    -o $(3)/synth/$(1).v -f $(2) $(5) > $(3)/synth/synth.log 2>&1 || { tail -30 $(3)/synth/synth.log; exit 1; }

# Without a skew limit the tree clocks the RAM macros of mel_ctx some 190 ps ahead of its
# registers, which leaves more hold to repair than buffers can. The limit is laypnr's own
# option of clock_tree_synthesis, so it is set here by unit and not in the layout config.
PNR_CTS_ARGS_mel_ctx := -sink_clustering_enable -repair_clock_nets -max_skew 30
PNR_CTS_ARGS_mel_sbuf := $(PNR_CTS_ARGS_mel_ctx)
PNR_CTS_ARGS_mel_fmap := $(PNR_CTS_ARGS_mel_ctx)

# The platform's wire values come from a correlation on other designs. Against laypnr's own
# extraction they put the clock tree of mel_fmap about 100 ps late at BC and its worst hold path's
# data 17 ps slow, so hold repair saw up to 27 ps more slack than the routed unit had. Its
# estimates come from the extraction rules instead (set_extraction_rules_file, which OpenROAD
# lacks), through the file that the flow sources for wire values.
PNR_ESTIMATE_mel_fmap := $(abspath tools/pnr_estimate.tcl)

# the stock flow from the netlist; -o keeps the flow from synthesizing again
# (1 unit, 2 folder, 3 config, 4 constraints)
PNR_RESULTS = $(abspath $(2))/results/asap7/$(1)/base
PNR_FLOW = mkdir -p $(call PNR_RESULTS,$(1),$(2)) && \
  cp $(2)/synth/$(1).v $(call PNR_RESULTS,$(1),$(2))/1_2_yosys.v && \
  cp $(4) $(call PNR_RESULTS,$(1),$(2))/1_2_yosys.sdc && \
  cd $(2) && env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath $(3)) UNIT=$(1) WORK_HOME=$(abspath $(2)) \
    SYNTH_NETLIST_FILES=$(abspath $(2))/synth/$(1).v OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
    $(if $(PNR_CTS_ARGS_$(1)),CTS_ARGS='$(PNR_CTS_ARGS_$(1))') \
    $(if $(PNR_ESTIMATE_$(1)),LAYER_PARASITICS_FILE=$(PNR_ESTIMATE_$(1))) \
    -o $(call PNR_RESULTS,$(1),$(2))/1_2_yosys.v -o $(call PNR_RESULTS,$(1),$(2))/1_2_yosys.sdc \
    finish > flow.log 2>&1 || { tail -40 flow.log; exit 1; }

# routed netlist against the RTL; eqcheck runs in the unit folder with its inputs one below
# (1 unit, 2 file list, 3 folder, 4 extra sources)
PNR_EQUIV = gatesyn ref --top $(1) $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)) \
    --findings $(3)/eq/findings.txt -o $(3)/eq/ref.v -f $(2) $(4) > $(3)/eq/ref.log 2>&1 && \
  cp $(call PNR_RESULTS,$(1),$(3))/6_final.v $(3)/eq/routed.v && \
  { echo "input_paths:"; \
    echo "  - ['eq/ref.v', 'eq/ref.v.boxes']"; \
    echo "  - ['eq/routed.v', 'eq/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(1)'"; \
    echo "verilog_design2_top: '$(1)'"; \
    echo "liberty_files:"; printf "  - '%s'\n" $(PNR_CELL_LIBS) $(PNR_MACRO_LIBS); \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    echo "hints: ['eq/stages']"; \
    echo "budget_wall_s: 1800"; \
    echo "report_json: 'eq/report.json'"; } > $(3)/eq/job.yaml && \
  cd $(3) && eqcheck --config eq/job.yaml > eq/eqcheck.log 2>&1; status=$$?; \
  tail -5 eq/eqcheck.log; exit $$status
