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
  ngp_adder_tree ngp_model_engine ngp_aligner ngp_tail ngp_link_tx ngp_link_rx

include tools/flow.mk
include tools/pnr.mk

# Benches
#
# A row gives the bench name, its toplevel, the files it adds to rtl/ngp_top.f
# and the macro models, its cocotb test directory, a time limit in seconds,
# and any -G, -D or +plusarg options. The simulator starts the toplevel's
# registers from random values. A bench whose testbench code sits above the
# design sets NAME.dut to the design module instead.
define bench_row
BENCHES += $(strip $1)
$(strip $1).top := $(strip $2)
$(strip $1).files := $(strip $3)
$(strip $1).tests := $(strip $4)
$(strip $1).seconds := $(strip $5)
$(strip $1).options := $(strip $6)
endef
bench = $(eval $(call bench_row,$1,$2,$3,$4,$5,$6))

$(call bench, wrappers, ngp_tb_wrappers, dv/tb/ngp_tb_wrappers.sv, dv/unit/wrappers, 600, +ngp_sync_jitter)
$(call bench, phasor, ngp_phasor, , dv/unit/phasor, 300, -GSIDE_W=16)
$(call bench, model_engine, ngp_tb_model_engine, dv/tb/ngp_tb_model_engine.sv, dv/unit/model_engine, 600)
model_engine.dut := ngp_model_engine
$(call bench, branch_filter, ngp_branch_filter, , dv/unit/branch_filter, 300)
$(call bench, ingest, ngp_tb_ingest, dv/tb/ngp_tb_ingest.sv, dv/unit/ingest, 600)
ingest.dut := ngp_ingest
$(call bench, beam_lane, ngp_tb_beam_lane, dv/tb/ngp_tb_beam_lane.sv, dv/unit/beam_lane, 600)
$(call bench, aligner, ngp_aligner, , dv/unit/aligner, 600)
$(call bench, tail, ngp_tail, , dv/unit/tail, 600)
$(call bench, top, ngp_tb_top, dv/tb/ngp_tb_top.sv, dv/top, 3600, --ports-only)
top.dut := ngp_top
$(call bench, link_tx, ngp_tb_link_tx, dv/tb/ngp_tb_link_tx.sv, dv/unit/link_tx, 600)
link_tx.dut := ngp_link_tx
$(call bench, link_rx, ngp_tb_link_rx, dv/tb/ngp_tb_link_rx.sv, dv/unit/link_rx, 600)
link_rx.dut := ngp_link_rx
$(call bench, ctrl, ngp_tb_ctrl, dv/tb/ngp_tb_ctrl.sv, dv/unit/ctrl, 600)
ctrl.dut := ngp_ctrl
$(call bench, chain, ngp_tb_chain, dv/tb/ngp_tb_top.sv dv/tb/ngp_tb_chain.sv, dv/chain, 3600, --ports-only)
chain.dut := ngp_top

# A bench with NAME.shards := K runs its tests in K parts side by side, named
# NAME.1 to NAME.K. On Verilator the parts share one build.
top.shards := 4
chain.shards := 8

# The chain is run in the simulator only. Its Verilator build takes about 5,500
# CPU seconds, so ALL_SIMS=1 adds it outside CI.
chain.sims := $(SIMULATOR)

# Gate-level runs of the laid-out units (make pnr): the bench, the unit's
# instance in its toplevel, and one bit-exact test. The phasor's bench widens
# its side channel by a parameter and the beam lane's holds two variants, so
# their netlists have no bench.
ngp_adder_tree.gate_bench := beam_lane
ngp_adder_tree.gate_instance := u_tree
ngp_adder_tree.gate_test := test_beam_lane.test_adder_tree
ngp_ctrl.gate_bench := ctrl
ngp_ctrl.gate_instance := dut
ngp_ctrl.gate_test := test_ctrl.test_register_map
ngp_model_engine.gate_bench := model_engine
ngp_model_engine.gate_instance := dut
ngp_model_engine.gate_test := test_model_engine.test_random_mode0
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

SIMS := $(SIMULATOR) verilator
SIM ?= $(SIMS)
# The longest benches start first
BENCH ?= $(filter chain top,$(BENCHES)) $(filter-out chain top,$(BENCHES))
# A test filter of your own runs each bench whole
SHARDING := $(if $(COCOTB_TEST_FILTER),,yes)
shard_names = $(if $(and $(SHARDING),$($1.shards)),$(foreach i,$(shell seq $($1.shards)),$1.$i),$1)
# A bench with NAME.sims runs only on those simulators unless ALL_SIMS=1
bench_sims = $(if $(and $($1.sims),$(if $(ALL_SIMS),,yes)),$(filter $($1.sims),$(SIM)),$(SIM))
RUNS := $(foreach b,$(BENCH),$(foreach s,$(call bench_sims,$b),$(foreach n,$(call shard_names,$b),$(BUILD)/$s/$n/exit)))

.PHONY: ci lint elab test coverage coverage-code model mutants mutants-ci formal synth pnr pnr-gate pnr-gate-top clean FORCE

ci: lint elab test mutants-ci formal

# Lint
lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/ngp_verilator.vlt -f $(TOP_FILES) -f $(MACRO_FILES)
	slang --top $(TOP) -Wextra -Werror -f rtl/lint/ngp_slang.f -f $(TOP_FILES) -f $(MACRO_FILES)

# Simulation
#
# Every run records its exit code and duration and never stops make, so the
# report below sees every bench. The report alone decides the result.
test:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k $(PARALLEL) $(RUNS)
	@$(PYTHON) tools/cocotb_bench.py report $(RUNS)

# Bound checkers of dv/sva/ join every bench, so the concurrent twins of the
# formal properties run under every test
SVA_FILES := $(sort $(wildcard dv/sva/*.sv))

bench_args = --toplevel $($1.top) --dut "$($1.dut)" --tests $($1.tests) --seed $(SEED) \
  --files $(TOP_FILES) $(MACRO_FILES) $(SVA_FILES) $($1.files) --options="$($1.options)"

$(BUILD)/%/exit: row = $(basename $(notdir $*))
$(BUILD)/%/exit: sim = $(firstword $(subst /, ,$*))
$(BUILD)/%/exit: shard = $(subst .,,$(suffix $(notdir $*)))
$(BUILD)/%/exit: shared_build = $(if $(and $(shard),$(filter verilator,$(sim))),--build $(BUILD)/$(sim)/$(row)/model)
$(BUILD)/%/exit: FORCE
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/results.xml $(@D)/sim.log
	@echo "running $*"
	@start=$$(date +%s); \
	timeout -k 30 $($(row).seconds) \
	  $(PYTHON) tools/cocotb_bench.py run --sim $(sim) --dir $(@D) $(call bench_args,$(row)) \
	  $(if $(shard),--shard $(shard)/$($(row).shards)) $(shared_build) \
	  > $(@D)/run.log 2>&1 && code=0 || code=$$?; \
	echo "$$code $$(( $$(date +%s) - start ))" > $@

# Shared Verilator build of a sharded bench. A failed build leaves no model,
# so every part fails and the report shows it.
define shared_build_rule
$(foreach i,$(shell seq $($1.shards)),$(BUILD)/verilator/$1.$i/exit): $(BUILD)/verilator/$1/model/done
$(BUILD)/verilator/$1/model/done: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@echo "building $1 for verilator"
	@timeout -k 30 $($1.seconds) $(PYTHON) tools/cocotb_bench.py build --sim verilator \
	  --dir $$(@D) $$(call bench_args,$1) > $$(@D)/run.log 2>&1 && touch $$@ || true
endef
$(foreach b,$(BENCHES),$(if $(and $(SHARDING),$($b.shards)),$(eval $(call shared_build_rule,$b))))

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
MUTANT_UNITS := wrappers phasor model_engine branch_filter ingest beam_lane aligner tail ctrl link_tx link_rx
UNITS ?=

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) $(UNITS)

mutants-ci:
	$(if $(strip $(MUTANT_UNITS)),$(PYTHON) dv/mutants/run.py --jobs $(JOBS) $(MUTANT_UNITS),@echo "no mutant units yet")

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
COVERAGE_RUNS = $(foreach b,$(BENCHES),$(foreach n,$(call shard_names,$b),$(BUILD)/verilator/$n))
COVERAGE_CHECKS := coverage-code

coverage: $(COVERAGE_CHECKS)

# Line and branch coverage of the shipped RTL
coverage-code:
	$(PYTHON) dv/coverage/report.py --out $(COVERAGE_DIR) --file-list $(TOP_FILES) \
	  --exclusions dv/coverage/exclusions.txt --known dv/coverage/known_misses.txt \
	  $(COVERAGE_RUNS:%=%/coverage.dat)


# Proofs
#
# Each proof NAME is dv/formal/NAME/NAME.sby with its harness, and runs in
# $(BUILD)/formal/NAME. Anything but a pass fails, a time-out included.
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_SECONDS ?= 600

formal:
	$(PYTHON) dv/formal/run.py --jobs $(JOBS) --seconds $(FORMAL_SECONDS) --build $(BUILD)/formal $(FORMAL_PROOFS)


clean:
	rm -rf $(BUILD)

FORCE:
