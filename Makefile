# Nagpur-BF lint, elaboration, simulation and model checks

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-builtin-rules

BUILD := build
PYTHON ?= python3
JOBS ?= $(shell nproc)
PARALLEL = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))
SEED ?= 1
export PYTHONPYCACHEPREFIX := $(abspath $(BUILD))/pycache

TOP := ngp_top
TOP_FILES := rtl/ngp_top.f
MACRO_FILES := rtl/ngp_macros_sim.f

SYNTH_SDC := syn/ngp_top.sdc
SYNTH_UNITS := ngp_ctrl ngp_beamformer ngp_ingest ngp_branch_filter ngp_beam_lane \
  ngp_adder_tree ngp_model_engine ngp_aligner ngp_tail ngp_link_tx ngp_link_rx ngp_sk

include tools/flow.mk
include tools/pnr.mk

# Benches
#
# A row gives the bench name, its toplevel, the files it adds to rtl/ngp_top.f
# and the macro models, its cocotb test directory, a time limit in seconds,
# and any -G, -D or +plusarg options. The simulator starts the toplevel's
# registers from random values. A bench whose testbench code sits above the
# design sets NAME.dut to the design module instead. A bench whose tests
# touch only the toplevel's signals takes --ports-only, so that Verilator keeps
# the modules below it hidden and free to optimize. The aligner, receiver and
# wrapper benches look inside their units and do not.
define bench_row
BENCHES += $(strip $1)
$(strip $1).top := $(strip $2)
$(strip $1).files := $(strip $3)
$(strip $1).tests := $(strip $4)
$(strip $1).seconds := $(strip $5)
$(strip $1).options := $(strip $6)
endef
bench = $(eval $(call bench_row,$1,$2,$3,$4,$5,$6))

$(call bench, wrappers, ngp_tb_wrappers, dv/tb/ngp_tb_wrappers.sv, dv/unit/wrappers, 900, +ngp_sync_jitter)
$(call bench, phasor, ngp_phasor, , dv/unit/phasor, 300, -GSIDE_W=16 --ports-only)
$(call bench, model_engine, ngp_tb_model_engine, dv/tb/ngp_tb_model_engine.sv, dv/unit/model_engine, 600, --ports-only)
model_engine.dut := ngp_model_engine
$(call bench, branch_filter, ngp_branch_filter, , dv/unit/branch_filter, 300, --ports-only)
$(call bench, ingest, ngp_tb_ingest, dv/tb/ngp_tb_ingest.sv, dv/unit/ingest, 600, --ports-only)
ingest.dut := ngp_ingest
$(call bench, beam_lane, ngp_tb_beam_lane, dv/tb/ngp_tb_beam_lane.sv, dv/unit/beam_lane, 600, --ports-only)
$(call bench, aligner, ngp_aligner, , dv/unit/aligner, 600)
$(call bench, tail, ngp_tail, , dv/unit/tail, 600, --ports-only)
$(call bench, top, ngp_tb_top, dv/tb/ngp_tb_top.sv, dv/top, 3600, --ports-only)
top.dut := ngp_top
$(call bench, link_tx, ngp_tb_link_tx, dv/tb/ngp_tb_link_tx.sv, dv/unit/link_tx, 600, --ports-only)
link_tx.dut := ngp_link_tx
$(call bench, link_rx, ngp_tb_link_rx, dv/tb/ngp_tb_link_rx.sv, dv/unit/link_rx, 600)
link_rx.dut := ngp_link_rx
$(call bench, ctrl, ngp_tb_ctrl, dv/tb/ngp_tb_ctrl.sv, dv/unit/ctrl, 600, --ports-only)
ctrl.dut := ngp_ctrl
$(call bench, sk, ngp_sk, , dv/unit/sk, 600, --ports-only)
$(call bench, chain, ngp_tb_chain, dv/tb/ngp_tb_top.sv dv/tb/ngp_tb_chain.sv dv/tb/ngp_top_hier.vlt, dv/chain, 3600, \
  --ports-only --hierarchical)
chain.dut := ngp_top
# The C++ compiler takes most of the CPU time of a Verilator build. With the
# model's per-cycle code at -O1 the top-level build takes about a quarter of
# its time at the default -Os and its long runs are no slower, and the unit
# benches build and run in half their time. Every bench, and so every mutant,
# builds that way.
$(foreach b,$(BENCHES),$(eval $b.cxx_opt := 1))

# The chain builds its three chips on Verilator as one hierarchical block
# (ngp_top_hier.vlt). Such a model crashes when it writes its coverage data at
# the end of a run, so this build counts none. The top bench covers the chip.
chain.no_coverage := yes

# CI and regression
#
# make test, which CI runs, runs every unit bench in both simulators. The top
# and chain benches run every test on Verilator, where they take about a tenth
# of the time, and in the simulator only the tests of NAME.SIM.ci, which still
# build the chip there. The tests of NAME.regress are left out on both.
# make regress runs every test of every bench in both simulators, and is due
# before each release and after any change to the datapath. A test filter of
# your own also runs each bench whole.
sk.regress := test_random_long
top.$(SIMULATOR).ci := test_table_end_decerr
chain.$(SIMULATOR).ci := test_wrong_position
chain.regress := test_full_rate_mode1 test_full_rate_mode2 test_width4_full_rate_mode1 test_width4_full_rate_mode2
top.regress := test_sk_largest_m_mode3

# A bench with NAME.shards := K runs its tests in K parts side by side, named
# NAME.1 to NAME.K, and NAME.SIM.shards sets K for one simulator. On Verilator
# the parts share one build.
top.shards := 4
chain.shards := 4
chain.$(SIMULATOR).shards := 2
ifndef REGRESS
top.$(SIMULATOR).shards := 1
chain.$(SIMULATOR).shards := 1
endif

# Gate-level runs of the laid-out units (make pnr): the bench, the unit's
# instance in its toplevel, one bit-exact test and any options of the unit's
# own. The phasor's netlist keeps its one-bit side channel, which its test
# reads from the port. The beam lane is laid out as lane 0, and its bench then
# holds that lane alone. The model engine's test writes the pairs of context 0
# alone, because writing a whole table took minutes on the netlist. The
# aligner's bench leaves out its readout check at gate level, as it looks
# inside the aligner, and its test still compares every emitted frame with the
# model at the ports.
ngp_adder_tree.gate_bench := beam_lane
ngp_adder_tree.gate_instance := u_tree
ngp_adder_tree.gate_test := test_beam_lane.test_adder_tree
ngp_phasor.gate_bench := phasor
ngp_phasor.gate_test := test_phasor.test_random
ngp_beam_lane.gate_bench := beam_lane
ngp_beam_lane.gate_instance := u_first
ngp_beam_lane.gate_test := test_beam_lane.test_random_full_rate
ngp_beam_lane.gate_options := -DNGP_GATE_FIRST_LANE
ngp_ctrl.gate_bench := ctrl
ngp_ctrl.gate_instance := dut
ngp_ctrl.gate_test := test_ctrl.test_register_map
ngp_model_engine.gate_bench := model_engine
ngp_model_engine.gate_instance := dut
ngp_model_engine.gate_test := test_model_engine.test_context0_table
ngp_aligner.gate_bench := aligner
ngp_aligner.gate_test := test_aligner.test_match
ngp_ingest.gate_bench := ingest
ngp_ingest.gate_instance := dut
ngp_ingest.gate_test := test_ingest.test_frames_all_modes
ngp_branch_filter.gate_bench := branch_filter
ngp_branch_filter.gate_test := test_branch_filter.test_reset_coefficients
ngp_tail.gate_bench := tail
ngp_tail.gate_test := test_tail.test_quantize_packets
ngp_link_rx.gate_bench := link_rx
ngp_link_rx.gate_instance := dut
ngp_link_rx.gate_test := test_link_rx.test_clean_link
ngp_link_tx.gate_bench := link_tx
ngp_link_tx.gate_instance := dut
ngp_link_tx.gate_test := test_link_tx.test_head_frames_every_mode
ngp_sk.gate_bench := sk
ngp_sk.gate_test := test_sk.test_bound_edges

SIMS := verilator $(SIMULATOR)
SIM ?= $(SIMS)
# Benches start slowest first, by their CPU time in make test, so that the
# short runs fill both cores at the end
SLOWEST_FIRST := chain top ingest wrappers aligner link_rx model_engine sk link_tx beam_lane ctrl \
  branch_filter tail phasor
BENCH ?= $(filter $(BENCHES),$(SLOWEST_FIRST)) $(filter-out $(SLOWEST_FIRST),$(BENCHES))
# A test filter of your own runs each bench whole
SHARDING := $(if $(COCOTB_TEST_FILTER),,yes)
shards = $(if $(SHARDING),$(or $($1.$2.shards),$($1.shards)))
shard_names = $(if $(call shards,$1,$2),$(foreach i,$(shell seq $(call shards,$1,$2)),$1.$i),$1)
# A bench with NAME.sims runs only on those simulators unless REGRESS=1
bench_sims = $(if $(and $($1.sims),$(if $(REGRESS),,yes)),$(filter $($1.sims),$(SIM)),$(SIM))
held_back = $(and $(SHARDING),$(if $(REGRESS),,yes))
skipped = $(if $(held_back),$($1.regress))
kept = $(if $(held_back),$($1.$2.ci))
RUNS := $(foreach b,$(BENCH),$(foreach s,$(call bench_sims,$b),\
  $(foreach n,$(call shard_names,$b,$s),$(BUILD)/$s/$n/exit)))
# The shared Verilator builds are the longest jobs, so they start first, and
# their parts start as soon as each is built. In make test every other run
# waits for the builds, because make gives a freed job slot to the run it
# reached first. make regress starts the simulator's long parts at once.
SHARED_BUILDS := $(foreach b,$(BENCH),$(if $(and $(call shards,$b,verilator),$(filter verilator,$(call bench_sims,$b))),\
  $(BUILD)/verilator/$b/model/done))
SHARED_RUNS := $(foreach b,$(BENCH),$(if $(and $(call shards,$b,verilator),$(filter verilator,$(call bench_sims,$b))),\
  $(foreach n,$(call shard_names,$b,verilator),$(BUILD)/verilator/$n/exit)))
ifndef REGRESS
$(filter-out $(SHARED_RUNS),$(RUNS)): | $(SHARED_BUILDS)
endif

.PHONY: ci lint elab model-test test regress coverage coverage-code coverage-points model mutants mutants-ci formal synth pnr pnr-gate pnr-gate-top clean FORCE

# The proofs run beside the other steps and fill the core that their
# single-threaded parts and last runs leave idle. Their report comes last.
ci:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory formal > $(BUILD)/formal.out 2>&1 & proofs=$$!; \
	$(MAKE) --no-print-directory lint elab model-test test coverage mutants-ci && code=0 || code=$$?; \
	wait $$proofs && proved=0 || proved=$$?; \
	cat $(BUILD)/formal.out; \
	exit $$(( code ? code : proved ))

# Lint
lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/ngp_verilator.vlt -f $(TOP_FILES) -f $(MACRO_FILES)
	slang --top $(TOP) -Wextra -Werror -f rtl/lint/ngp_slang.f -f $(TOP_FILES) -f $(MACRO_FILES)

# The NumPy model's own tests, against float64 statistics and the
# specification's worked cases
model-test:
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider

# Simulation
#
# Every run records its exit code and duration and never stops make, so the
# report below sees every bench. The report alone decides the result.
test:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k $(PARALLEL) $(SHARED_BUILDS) $(RUNS)
	@$(PYTHON) tools/cocotb_bench.py report $(RUNS)

regress:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory test REGRESS=1

# A compiler cache serves Verilator's run library, the same in every build, and
# whatever else a mutant copy leaves unchanged
export OBJCACHE := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros

# Bound checkers of dv/sva/ join every bench, so the concurrent twins of the
# formal properties run under every test
SVA_FILES := $(sort $(wildcard dv/sva/*.sv))

# LINE_COVERAGE=0 builds Verilator models without line and branch counts
LINE_COVERAGE ?= 1
bench_args = --toplevel $($1.top) --dut "$($1.dut)" --tests $($1.tests) --seed $(SEED) \
  --files $(TOP_FILES) $(MACRO_FILES) $(SVA_FILES) $($1.files) --options="$($1.options)" \
  $(if $(or $(filter 0,$(LINE_COVERAGE)),$($1.no_coverage)),--no-coverage) \
  $(if $($1.cxx_opt),--cxx-opt $($1.cxx_opt))

$(BUILD)/%/exit: row = $(basename $(notdir $*))
$(BUILD)/%/exit: sim = $(firstword $(subst /, ,$*))
$(BUILD)/%/exit: shard = $(subst .,,$(suffix $(notdir $*)))
$(BUILD)/%/exit: shared_build = $(if $(and $(shard),$(filter verilator,$(sim))),--build $(BUILD)/$(sim)/$(row)/model)
$(BUILD)/%/exit: FORCE
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/results.xml $(@D)/sim.log
	@echo "running $*"
	@start=$$(date +%s); \
	$(TIME_CPU) -o $(@D)/cpu timeout -k 30 $($(row).seconds) \
	  $(PYTHON) tools/cocotb_bench.py run --sim $(sim) --dir $(@D) $(call bench_args,$(row)) \
	  $(if $(shard),--shard $(shard)/$(call shards,$(row),$(sim))) $(shared_build) \
	  $(if $(call skipped,$(row),$(sim)),--skip "$(call skipped,$(row),$(sim))") \
	  $(if $(call kept,$(row),$(sim)),--keep "$(call kept,$(row),$(sim))") \
	  > $(@D)/run.log 2>&1 && code=0 || code=$$?; \
	echo "$$code $$(( $$(date +%s) - start )) $$(tail -n 1 $(@D)/cpu)" > $@

# CPU seconds of a run and its children, for the report
TIME_CPU := /usr/bin/time -f "%U %S"

# Shared Verilator build of a sharded bench. A failed build leaves no model,
# so every part fails and the report shows it.
define shared_build_rule
$(foreach i,$(shell seq $(call shards,$1,verilator)),$(BUILD)/verilator/$1.$i/exit): $(BUILD)/verilator/$1/model/done
$(BUILD)/verilator/$1/model/done: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@echo "building $1 for verilator"
	@start=$$$$(date +%s); \
	$(TIME_CPU) -o $$(@D)/cpu timeout -k 30 $($1.seconds) $(PYTHON) tools/cocotb_bench.py build --sim verilator \
	  --dir $$(@D) $$(call bench_args,$1) > $$(@D)/run.log 2>&1 && touch $$@ || true; \
	echo "build $$$$(( $$$$(date +%s) - start )) $$$$(tail -n 1 $$(@D)/cpu)" > $$(@D)/time
endef
$(foreach b,$(BENCHES),$(if $(call shards,$b,verilator),$(eval $(call shared_build_rule,$b))))

# Murphi models, outside CI
MODEL_DIR := dv/murphi
MODELS := $(wildcard $(MODEL_DIR)/*.m)
MODEL_SECONDS := 300

model: $(MODELS:$(MODEL_DIR)/%.m=$(BUILD)/model/%.ok)

$(BUILD)/model/%.ok: $(MODEL_DIR)/%.m
	@mkdir -p $(@D)
	rumur --output $(BUILD)/model/$*.c $<
	cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	@echo "checking $*"
	@timeout -k 10 $(MODEL_SECONDS) $(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1 || { \
	  code=$$?; tail -n 20 $(BUILD)/model/$*.log; \
	  [ $$code -lt 124 ] || echo "$*: time-out after $(MODEL_SECONDS) s"; exit 1; }
	@tail -n 4 $(BUILD)/model/$*.log
	@touch $@

# Mutants: deliberate test bugs from dv/mutants/table.csv, each run on a copy.
# MUTANT_UNITS lists the units whose own tests pass, which CI runs.
MUTANT_UNITS := wrappers phasor model_engine branch_filter ingest beam_lane aligner tail ctrl link_tx link_rx sk
UNITS ?=

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) $(UNITS)

# In CI a bench's pass on the product is taken from make test, which has just run it
mutants-ci:
	$(if $(strip $(MUTANT_UNITS)),$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --passed-in $(BUILD) $(MUTANT_UNITS),@echo "no mutant units yet")

# Synthesis of the full design, outside CI
synth: $(BUILD)/synth/$(SYNTH_TOP)/summary.txt
	@cat $<

# Coverage
#
# The Verilator runs of make test are the coverage runs, so this reads the
# data they left and runs nothing again. Every bench counts, the chain too,
# and a run without data fails. Each check is a target of its own, listed in
# COVERAGE_CHECKS, and -k runs the rest when one fails.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_RUNS = $(foreach b,$(BENCHES),$(if $($b.no_coverage),,\
  $(foreach n,$(call shard_names,$b,verilator),$(BUILD)/verilator/$n)))
COVERAGE_CHECKS := coverage-code coverage-points

coverage: $(COVERAGE_CHECKS)

# Line and branch coverage of the shipped RTL
coverage-code:
	$(PYTHON) dv/coverage/report.py --out $(COVERAGE_DIR) --file-list $(TOP_FILES) \
	  --exclusions dv/coverage/exclusions.txt --known dv/coverage/known_misses.txt \
	  $(COVERAGE_RUNS:%=%/coverage.dat)

# Functional cover points of the test plan, from every run of both simulators
coverage-points:
	$(PYTHON) dv/lib/check_cover.py $(BUILD)


# Proofs
#
# Each proof NAME is dv/formal/NAME/NAME.sby with its harness, and runs in
# $(BUILD)/formal/NAME. Anything but a pass fails, a time-out included.
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*/*.sby))
# A PDR run can take minutes longer than the run before it on the same model,
# so each proof gets 20 minutes
FORMAL_SECONDS ?= 1200

formal:
	$(PYTHON) dv/formal/run.py --jobs $(JOBS) --seconds $(FORMAL_SECONDS) --build $(BUILD)/formal $(FORMAL_PROOFS)


clean:
	rm -rf $(BUILD)

FORCE:
