# Layout by unit, in build/pnr/UNIT

PNR_UNITS ?= ngp_adder_tree ngp_phasor ngp_ctrl ngp_model_engine ngp_aligner ngp_ingest \
  ngp_branch_filter ngp_beam_lane ngp_tail ngp_link_rx ngp_link_tx ngp_sk
UNIT ?= $(PNR_UNITS)
PNR_CONFIG := syn/config.mk
PNR_CORES ?= 4
PNR_THREADS ?= 4
PNR_EQ_SECONDS ?= 1800
PNR_ROUTER := $(shell command -v laypnr)

pnr_dir = $(BUILD)/pnr/$1
pnr_results = $(BUILD)/pnr/$1/flow/results/asap7/$1/base
# The netlist and the stamps of each step are kept for reruns and the
# gate-level benches
.PRECIOUS: $(BUILD)/pnr/%/synth/netlist.v $(BUILD)/pnr/%/flow.done $(BUILD)/pnr/%/eq.done

pnr_timed = (start=$$(date +%s); $2; code=$$?; echo $$(( $$(date +%s) - start )) > $1; exit $$code)

# Synthesis with stages for the equivalence checker. The unit is flattened,
# as the router lays it out whole.
$(BUILD)/pnr/%/synth/netlist.v: tools/synth.tcl $(SYNTH_SDC) $(TOP_FILES) $(SYNTH_SOURCES)
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "$*: synthesis, log in $(@D)/synth.log"
	@$(call pnr_timed,$(call pnr_dir,$*)/synth.seconds,\
	  TMPDIR=/tmp gatesyn tools/synth.tcl top $* filelist $(TOP_FILES) sdc $(SYNTH_SDC) \
	  out $(abspath $(@D)) threads $(PNR_THREADS) libs "$(SYNTH_LIBS)" lefs "$(SYNTH_LEFS)" \
	  stages $(abspath $(@D))/stages > $(@D)/synth.log 2>&1) \
	  || { grep -E '^ERROR' $(@D)/synth.log | head -n 20; exit 1; }
	@mv $(@D)/$*.v $@

# Layout. The flow's own synthesis step is skipped, because make is told
# that its netlist and constraints are made already. ROUTED_REPAIR_TCL is
# the repair after detailed routing, which syn/config.mk gives the units
# that need it as their POST_DETAIL_ROUTE_TCL.
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$1 \
  WORK_HOME=$(abspath $(call pnr_dir,$1))/flow \
  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(abspath $(call pnr_dir,$1))/synth/netlist.v \
  ROUTED_REPAIR_TCL=$(abspath tools/routed_repair.tcl) \
  -o $(abspath $(call pnr_results,$1))/1_2_yosys.v -o $(abspath $(call pnr_results,$1))/1_2_yosys.sdc

$(BUILD)/pnr/%/flow.done: $(BUILD)/pnr/%/synth/netlist.v $(PNR_CONFIG) $(SYNTH_SDC) syn/pnr_signoff.tcl \
  syn/macro_place.tcl syn/cts_repair.tcl tools/routed_repair.tcl
	@rm -rf $(call pnr_dir,$*)/flow $@
	@mkdir -p $(call pnr_results,$*)
	@cp $< $(call pnr_results,$*)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@echo "$*: layout, log in $(call pnr_dir,$*)/flow.log"
	@$(call pnr_timed,$(call pnr_dir,$*)/flow.seconds,\
	  $(call pnr_flow,$*) finish > $(call pnr_dir,$*)/flow.log 2>&1) \
	  || { tail -n 20 $(call pnr_dir,$*)/flow.log; exit 1; }
	@$(call pnr_flow,$*) RUN_SCRIPT=$(abspath syn/pnr_signoff.tcl) RUN_LOG_NAME_STEM=7_signoff run \
	  > $(call pnr_dir,$*)/signoff.log 2>&1 || { tail -n 20 $(call pnr_dir,$*)/signoff.log; exit 1; }
	@touch $@

# Equivalence of the routed netlist with the RTL. eqcheck wants its inputs
# one folder below the folder it runs in.
pnr_clocks = $(filter i_clk i_rx_clk i_tx_clk,$(shell sed -n -E 's/^\s*input\s+(logic\s+)?(i_\w*clk)\s*,?.*/\2/p' rtl/$1.sv))

$(BUILD)/pnr/%/eq.done: $(BUILD)/pnr/%/flow.done
	@rm -rf $(call pnr_dir,$*)/eq $@ && mkdir -p $(call pnr_dir,$*)/eq/in
	@cp $(call pnr_results,$*)/6_final.v $(call pnr_dir,$*)/eq/in/net.v
	@cp -r $(call pnr_dir,$*)/synth/stages $(call pnr_dir,$*)/eq/in/stages
	@echo "$*: equivalence, log in $(call pnr_dir,$*)/eq/eq.log"
	@gatesyn ref --top $* $(addprefix --lib ,$(SYNTH_LIBS)) -o $(call pnr_dir,$*)/eq/in/ref.v \
	  --findings $(call pnr_dir,$*)/eq/in/findings.txt --ignore-assertions \
	  $(SYNTH_SOURCES) > $(call pnr_dir,$*)/eq/ref.log 2>&1 || { tail -n 20 $(call pnr_dir,$*)/eq/ref.log; exit 1; }
	@$(PYTHON) tools/pnr_eq_job.py --top $* --clocks "$(call pnr_clocks,$*)" \
	  --libs "$(abspath $(SYNTH_LIBS))" --findings $(call pnr_dir,$*)/eq/in/findings.txt --seconds $(PNR_EQ_SECONDS) > $(call pnr_dir,$*)/eq/job.yaml
	@cd $(call pnr_dir,$*)/eq && $(call pnr_timed,../eq.seconds,\
	  timeout -k 30 $$(( $(PNR_EQ_SECONDS) + 300 )) eqcheck --config job.yaml > eq.log 2>&1); \
	  echo $$? > exit
	@touch $@

# Summary of one unit, and of all
$(BUILD)/pnr/%/summary.txt: FORCE
	@$(MAKE) --no-print-directory -k $(BUILD)/pnr/$*/eq.done $(BUILD)/pnr/$*/gate.done || true
	@$(PYTHON) tools/pnr_summary.py --dir $(call pnr_dir,$*) --unit $* > $@ || true
	@cat $@

pnr:
	@for unit in $(UNIT); do $(MAKE) --no-print-directory $(BUILD)/pnr/$$unit/summary.txt; done
	@$(PYTHON) tools/pnr_summary.py $(foreach u,$(UNIT),--dir $(call pnr_dir,$u) --unit $u)

# Gate level: the routed netlist in the unit's own bench on poppy, with the
# cell models of the platform and without timing. The reset check runs in
# four states from X. The bit-exact test of the bench then runs on its own,
# with the netlist started from random values as in the RTL benches, because
# four states make a product of an unknown history and a zero coefficient
# unknown where the silicon gives zero. The bound checkers of dv/sva/ are left
# out, as they look inside the RTL. Synthesis has fixed the unit's parameters,
# so the bench's -G options are dropped, and UNIT.gate_options adds options
# of the unit's own, such as a define that leaves out variants the netlist
# does not hold.
PNR_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v))
PNR_GATE_SECONDS ?= 3600
pnr_gate_bench = $($1.gate_bench)
pnr_gate_run = $(call pnr_dir,$1)/$3/poppy/$(call pnr_gate_bench,$1).$2

# Unit, run (reset or test), test filter, further options, folder
define pnr_gate_call
NGP_GATE_UNIT=$1 NGP_GATE_INSTANCE=$($1.gate_instance) COCOTB_TEST_FILTER='^($(subst .,\.,$3))$$' \
timeout -k 30 $(PNR_GATE_SECONDS) $(PYTHON) tools/cocotb_bench.py run --sim poppy \
  --dir $(call pnr_gate_run,$1,$2,$5) --gate-level $4 --extra-tests dv/gate --dut $1 \
  --toplevel $($(call pnr_gate_bench,$1).top) --tests $($(call pnr_gate_bench,$1).tests) --seed $(SEED) \
  --files $(call pnr_dir,$1)/$5/rtl.f $(MACRO_FILES) $(abspath $(PNR_CELL_MODELS)) \
    $(abspath $(call pnr_dir,$1))/$5/net.v $($(call pnr_gate_bench,$1).files) \
  --options="$(filter-out --ports-only -G%,$($(call pnr_gate_bench,$1).options)) $($1.gate_options)" \
  > $(call pnr_gate_run,$1,$2,$5)/run.log 2>&1 && code=0 || code=$$?; \
echo "$$code $$(( $$(date +%s) - start ))" > $(call pnr_gate_run,$1,$2,$5)/exit
endef

# Unit, folder, netlist
define pnr_gate_steps
@rm -rf $(call pnr_dir,$1)/$2 && mkdir -p $(call pnr_dir,$1)/$2
@test -n "$(call pnr_gate_bench,$1)" || { echo "not run: $1 has no gate-level bench" \
  > $(call pnr_dir,$1)/$2/result.txt; echo "$1: no gate-level bench"; exit 1; }
@mkdir -p $(call pnr_gate_run,$1,reset,$2) $(call pnr_gate_run,$1,test,$2)
@grep -v -x "rtl/$1.sv" $(TOP_FILES) > $(call pnr_dir,$1)/$2/rtl.f
@cp $3 $(call pnr_dir,$1)/$2/net.v
@echo "$1: gate level in bench $(call pnr_gate_bench,$1), logs in $(call pnr_dir,$1)/$2/poppy"
@begin=$$(date +%s); \
start=$$(date +%s); $(call pnr_gate_call,$1,reset,test_gate_reset.test_reset_from_x,--from-x,$2); \
start=$$(date +%s); $(call pnr_gate_call,$1,test,$($1.gate_test),,$2); \
echo $$(( $$(date +%s) - begin )) > $(call pnr_dir,$1)/$2.seconds
@$(PYTHON) tools/cocotb_bench.py report $(call pnr_gate_run,$1,reset,$2)/exit $(call pnr_gate_run,$1,test,$2)/exit \
  > $(call pnr_dir,$1)/$2/report.txt \
  && grep -q -x "2 passed, 0 failed" $(call pnr_dir,$1)/$2/report.txt \
  && echo "pass, reset from X and $($1.gate_test)" > $(call pnr_dir,$1)/$2/result.txt \
  || { echo "FAIL, $$(grep -m 1 -o -E 'FAILED: .{0,100}' $(call pnr_dir,$1)/$2/report.txt)" \
       > $(call pnr_dir,$1)/$2/result.txt; cat $(call pnr_dir,$1)/$2/report.txt; exit 1; }
endef

$(BUILD)/pnr/%/gate.done: $(BUILD)/pnr/%/flow.done
	@rm -f $@
	$(call pnr_gate_steps,$*,gate,$(call pnr_results,$*)/6_final.v)
	@touch $@

# The same runs on the synthesized netlist, which needs no layout
# (make pnr-gate-synth UNIT=...). Results go to build/pnr/UNIT/gate-synth.
$(BUILD)/pnr/%/gate-synth.done: $(BUILD)/pnr/%/synth/netlist.v FORCE
	@rm -f $@
	$(call pnr_gate_steps,$*,gate-synth,$<)
	@touch $@

.PHONY: pnr-gate-synth
pnr-gate-synth:
	@for unit in $(UNIT); do $(MAKE) --no-print-directory -k $(BUILD)/pnr/$$unit/gate-synth.done || true; done
	@for unit in $(UNIT); do echo "$$unit: $$(cat $(call pnr_dir,$$unit)/gate-synth/result.txt 2>/dev/null \
	  || echo FAIL, no result), $$(cat $(call pnr_dir,$$unit)/gate-synth.seconds 2>/dev/null || echo -) s"; done

pnr-gate:
	@for unit in $(UNIT); do $(MAKE) --no-print-directory -k $(BUILD)/pnr/$$unit/gate.done || true; done
	@$(PYTHON) tools/pnr_summary.py $(foreach u,$(UNIT),--dir $(call pnr_dir,$u) --unit $u)

# The whole chip at gate level, with its beam lanes at RTL. The netlist of
# make synth (3.3M cells) did not fit in the simulator's memory, so the top is
# synthesized again with the lane as a black box. Each lane instance is then
# written with its own ANTENNA and SLOT, and the simulator builds the RTL lane
# for it from rtl.f. The other units are kept as in make synth.
#
# The reset check is the one of the unit runs, on poppy in four states from
# X. poppy ran the bit-exact test at 30 to 60 cycles a minute, so that test
# runs on Verilator, with every flop, lane, macro and the bench started from
# random values as in the RTL benches. With the platform's cell models,
# Verilator's elaboration of this netlist passed 10 GB, and its choice of
# which cells to inline counts each cell's instances over the whole design,
# which took hours. Each cell is therefore written as its Liberty function
# (dv/gate/cell_assigns.py, flops as registers of their next state), and each
# unit is built once as a hierarchical block. The Verilator build and run are
# niced, each of their processes is held to PNR_TOP_GATE_MEMORY_GB of address
# space, and the build takes PNR_TOP_GATE_JOBS jobs. Each run is stopped
# after PNR_TOP_GATE_SECONDS, and the bench's cycle count, logged every
# PNR_TOP_GATE_PROGRESS core cycles, tells how far it got.
PNR_TOP_GATE_SECONDS ?= 3000
PNR_TOP_GATE_THREADS ?= 1
PNR_TOP_GATE_PROGRESS ?= 100
PNR_TOP_GATE_TEST ?= test_top.test_full_rate_bitexact
PNR_TOP_GATE_MEMORY_GB ?= 10
PNR_TOP_GATE_JOBS ?= 2
PNR_TOP_GATE_BUILD_SECONDS ?= 7200
PNR_TOP_BOXES := ngp_beam_lane
pnr_top_synth := $(BUILD)/pnr/$(TOP)/box-synth
pnr_top_gate := $(BUILD)/pnr/$(TOP)/gate
pnr_top_run = $(pnr_top_gate)/poppy/top_gate.$1
pnr_top_model := $(pnr_top_gate)/verilator/model
pnr_top_vrun := $(pnr_top_gate)/verilator/top_gate
pnr_top_limit = nice prlimit --as=$$(( $(PNR_TOP_GATE_MEMORY_GB) << 30 ))

$(pnr_top_synth)/$(TOP).v: tools/synth.tcl $(SYNTH_SDC) $(TOP_FILES) $(SYNTH_SOURCES)
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "$(TOP): synthesis with $(PNR_TOP_BOXES) as black box, log in $(@D)/synth.log"
	@TMPDIR=/tmp /usr/bin/time -v -o $(@D)/time.txt \
	  gatesyn tools/synth.tcl top $(TOP) filelist $(TOP_FILES) sdc $(SYNTH_SDC) \
	  out $(abspath $(@D)) threads $(SYNTH_THREADS) libs "$(SYNTH_LIBS)" lefs "$(SYNTH_LEFS)" \
	  keep "$(filter-out $(PNR_TOP_BOXES),$(SYNTH_UNITS))" keep_mode -ports blackbox "$(PNR_TOP_BOXES)" \
	  > $(@D)/synth.log 2>&1 || { grep -E '^(ERROR|Command terminated)' $(@D)/synth.log $(@D)/time.txt | head -n 20; exit 1; }
	@grep -E '^cells|^registers' $(@D)/results.txt
	@grep -E 'Maximum resident|Elapsed' $(@D)/time.txt

# Run (reset or test), test filter, further options
define pnr_top_gate_call
start=$$(date +%s); \
NGP_GATE_UNIT=$(TOP) NGP_GATE_INSTANCE=dut NGP_PROGRESS_CYCLES=$(PNR_TOP_GATE_PROGRESS) \
COCOTB_TEST_FILTER='^($(subst .,\.,$2))$$' \
/usr/bin/time -v -o $(call pnr_top_run,$1)/time.txt timeout -k 30 $(PNR_TOP_GATE_SECONDS) \
  $(PYTHON) tools/cocotb_bench.py run --sim poppy --dir $(call pnr_top_run,$1) --gate-level $3 \
  --threads $(PNR_TOP_GATE_THREADS) \
  --extra-tests dv/gate --dut $(TOP) --toplevel $(top.top) --tests $(top.tests) --seed $(SEED) \
  --files $(pnr_top_gate)/rtl.f $(MACRO_FILES) $(abspath $(PNR_CELL_MODELS)) \
    $(abspath $(pnr_top_gate))/net.v $(top.files) \
  > $(call pnr_top_run,$1)/run.log 2>&1 && code=0 || code=$$?; \
echo "$$code $$(( $$(date +%s) - start ))" > $(call pnr_top_run,$1)/exit; \
echo "$1: $$(grep -E '^\s+[0-9.]+ns ' $(call pnr_top_run,$1)/run.log | tail -n 1 \
  | sed -E 's/^\s+([0-9.]+)ns.*/simulated up to \1 ns/' || echo 'no time stamp in the log'), \
  $$(grep -o -E 'cycle [0-9]+, TB \S+' $(call pnr_top_run,$1)/run.log | tail -n 1 || echo 'no cycle count'), \
  $$(grep -o -E 'Maximum resident.*' $(call pnr_top_run,$1)/time.txt), $$(grep -o -E 'Elapsed.*' $(call pnr_top_run,$1)/time.txt)"
endef

# The bit-exact test on Verilator: the build, then the run of its model
pnr_top_verilator_args = --sim verilator --gate-level --no-coverage --cxx-opt $(top.cxx_opt) \
  --dut $(TOP) --toplevel $(top.top) --tests $(top.tests) --seed $(SEED) \
  --files $(pnr_top_gate)/rtl.f $(MACRO_FILES) $(abspath $(pnr_top_gate))/net_functions.v \
    $(abspath $(pnr_top_gate))/units.vlt $(top.files) --options="$(top.options) --hierarchical"

define pnr_top_verilator_calls
/usr/bin/time -v -o $(pnr_top_model)/../build.time.txt timeout -k 30 $(PNR_TOP_GATE_BUILD_SECONDS) \
  $(pnr_top_limit) $(PYTHON) tools/cocotb_bench.py build --dir $(pnr_top_model) \
  --threads $(PNR_TOP_GATE_JOBS) $(pnr_top_verilator_args) > $(pnr_top_model)/../build.log 2>&1 \
  || echo "verilator build: failed, see $(pnr_top_model)/../build.log"; \
echo "verilator build: $$(grep -o -E 'Maximum resident.*' $(pnr_top_model)/../build.time.txt), \
  $$(grep -o -E 'Elapsed.*' $(pnr_top_model)/../build.time.txt)"; \
start=$$(date +%s); \
NGP_GATE_UNIT=$(TOP) NGP_GATE_INSTANCE=dut NGP_PROGRESS_CYCLES=$(PNR_TOP_GATE_PROGRESS) \
COCOTB_TEST_FILTER='^($(subst .,\.,$(PNR_TOP_GATE_TEST)))$$' \
/usr/bin/time -v -o $(pnr_top_vrun)/time.txt timeout -k 30 $(PNR_TOP_GATE_SECONDS) \
  $(pnr_top_limit) $(PYTHON) tools/cocotb_bench.py run --dir $(pnr_top_vrun) --build $(pnr_top_model) \
  $(pnr_top_verilator_args) > $(pnr_top_vrun)/run.log 2>&1 && code=0 || code=$$?; \
seconds=$$(( $$(date +%s) - start )); echo "$$code $$seconds" > $(pnr_top_vrun)/exit; \
cycle=$$(grep -o -E 'cycle [0-9]+, TB \S+' $(pnr_top_vrun)/sim.log | tail -n 1 | cut -d ' ' -f 2 | tr -d ,); \
echo "verilator test: $${cycle:-no} cycles logged in $$seconds s$${cycle:+ ($$(( cycle / (seconds > 0 ? seconds : 1) )) a second)}, \
  $$(grep -o -E 'Maximum resident.*' $(pnr_top_vrun)/time.txt)"
endef

pnr-gate-top: $(pnr_top_synth)/$(TOP).v
	@rm -rf $(pnr_top_gate) && mkdir -p $(call pnr_top_run,reset) $(pnr_top_model) $(pnr_top_vrun)
	@printf '%s\n' rtl/ngp_pkg.sv rtl/ngp_regfile_pkg.sv $(PNR_TOP_BOXES:%=rtl/%.sv) > $(pnr_top_gate)/rtl.f
	@cp $< $(pnr_top_gate)/net.v
	@{ echo '`verilator_config'; sed -n -E 's/^module (ngp_\w+)\(.*/hier_block -module "\1"/p' $< \
	  | grep -v '"$(TOP)"'; } > $(pnr_top_gate)/units.vlt
	@$(PYTHON) dv/gate/cell_assigns.py --lib $(SYNTH_CELL_LIBS) --netlist $< --out $(pnr_top_gate)/net_functions.v \
	  --proof $(pnr_top_gate)/cell_proof
	@echo "$(TOP): gate level in bench top with $(PNR_TOP_BOXES) at RTL, logs in $(pnr_top_gate)"
	@$(pnr_top_verilator_calls)
	@$(call pnr_top_gate_call,reset,test_gate_reset.test_reset_from_x,--from-x)
	@awk '$$1 == "cells" { cells = $$2 } $$1 == "registers" { flops = $$2 } \
	  END { print "netlist: " cells " cells, " flops " flops, $(PNR_TOP_BOXES) at RTL" }' $(pnr_top_synth)/results.txt
	@$(PYTHON) tools/cocotb_bench.py report $(call pnr_top_run,reset)/exit $(pnr_top_vrun)/exit
