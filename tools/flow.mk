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
