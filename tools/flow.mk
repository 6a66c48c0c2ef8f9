# Tool bindings, included by the Makefile

# Simulator for the cocotb benches, beside Verilator
SIMULATOR := poppy

# Elaboration with the chip rules
#
# The ASAP7 macro models are read as trusted sources and kept as black boxes,
# so only our own RTL is judged.
MACRO_SOURCES = $(shell sed -e 's://.*::' $(MACRO_FILES))
MACRO_MODULES = $(filter fakeram7_% fakeregfile_%,\
  $(shell sed -n -E 's/^\s*module\s+(\w+).*/\1/p' $(MACRO_SOURCES)))

elab:
	@mkdir -p $(BUILD)/elab
	gatesyn lint --top $(TOP) --rules chip --no-latches \
	  $(addprefix --ours ,$(MACRO_SOURCES)) $(addprefix --blackbox ,$(MACRO_MODULES)) \
	  -f $(TOP_FILES) 2>&1 | tee $(BUILD)/elab/lint.log

# Synthesis at the slow corner, outside CI
#
# RVT standard cells at the slow corner, then the macro libraries, which must
# come last because the first library sets the time unit. A unit can be built
# alone from the same constraints with SYNTH_TOP=module.
ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LEF = $(FLOW_HOME)/platforms/asap7/lef
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,\
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(MACRO_MODULES:%=$(ASAP7_LIB)/%.lib)
SYNTH_LEFS = $(ASAP7_LEF)/asap7_tech_1x_201209.lef $(ASAP7_LEF)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(MACRO_MODULES:%=$(ASAP7_LEF)/%.lef)
SYNTH_TOP ?= $(TOP)
SYNTH_DIR = $(BUILD)/synth/$(SYNTH_TOP)
SYNTH_THREADS ?= $(JOBS)
SYNTH_SOURCES = $(shell sed -e 's://.*::' $(TOP_FILES))
SYNTH_KEEP = $(if $(filter $(TOP),$(SYNTH_TOP)),$(SYNTH_UNITS),\
  $(filter $(shell sed -n -E 's/^\s*(ngp_\w+).*/\1/p' rtl/$(SYNTH_TOP).sv),$(SYNTH_UNITS)))

# The units keep their own ports and are built once per variant, so that
# each is counted apart and the memory of the run stays within the machine.
# A unit built alone keeps the units it holds.
$(SYNTH_DIR)/summary.txt: tools/synth.tcl tools/synth_summary.py $(SYNTH_SDC) $(TOP_FILES) $(SYNTH_SOURCES)
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@echo "synthesizing $(SYNTH_TOP), log in $(SYNTH_DIR)/synth.log"
	@TMPDIR=/tmp /usr/bin/time -v -o $(SYNTH_DIR)/time.txt \
	  gatesyn tools/synth.tcl top $(SYNTH_TOP) filelist $(TOP_FILES) sdc $(SYNTH_SDC) \
	  out $(SYNTH_DIR) threads $(SYNTH_THREADS) libs "$(SYNTH_LIBS)" lefs "$(SYNTH_LEFS)" \
	  keep "$(SYNTH_KEEP)" keep_mode -ports \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { grep -E '^(ERROR|Command terminated)' $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/time.txt | head -n 20; exit 1; }
	@$(PYTHON) tools/synth_summary.py --dir $(SYNTH_DIR) --top $(SYNTH_TOP) > $@.part
	@mv $@.part $@
