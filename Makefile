# Givors-VENC build and test

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
SEED ?= 1
# Compile jobs of each Verilator build, 0 for one per processor
BUILD_JOBS ?= 0

# Cache the C++ compiles of the Verilator builds. The mutant copies inherit
# the cache and its base folder, so a mutant recompiles only the files that
# its fault changes.
CCACHE ?= $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export UNOPTIMIZED_CCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

RTL_LIST ?= rtl/gve_top.f
MACRO_LIST := rtl/sim_macros.f
LINT_WAIVERS := rtl/lint_waivers.vlt
KNOWN_ISSUES := dv/known_issues.txt

# Shipped tops, each linted and elaborated on its own
LINT_TOPS := gve_top

COMMON_SOURCES := \
	rtl/common/gve_fifo.sv \
	rtl/common/gve_skid.sv \
	rtl/common/gve_ram_sp.sv \
	rtl/common/gve_ram_1r1w.sv

# Order checkers of the formal proofs, bound into the common buffers' tests
FIFO_CHECK_SOURCES := dv/formal/gve_check_pick.sv dv/formal/gve_order_check.sv dv/formal/gve_fifo_bind.sv
SKID_CHECK_SOURCES := dv/formal/gve_check_pick.sv dv/formal/gve_order_check.sv dv/formal/gve_skid_bind.sv

# Unit tests: top module, sources and extra Verilator options of each
common_fifo_d5_TOP := tb_gve_fifo
common_fifo_d5_SOURCES := $(COMMON_SOURCES) $(FIFO_CHECK_SOURCES) dv/unit/common/tb_gve_fifo.sv
common_fifo_d5_FLAGS := -GDEPTH=5

common_fifo_d8_TOP := tb_gve_fifo
common_fifo_d8_SOURCES := $(COMMON_SOURCES) $(FIFO_CHECK_SOURCES) dv/unit/common/tb_gve_fifo.sv
common_fifo_d8_FLAGS := -GDEPTH=8 -GSEED=7

common_skid_TOP := tb_gve_skid
common_skid_SOURCES := $(COMMON_SOURCES) $(SKID_CHECK_SOURCES) dv/unit/common/tb_gve_skid.sv

unit_dec_sfifo_TOP := tb_gve_dec_sfifo
unit_dec_sfifo_SOURCES := rtl/pkg/gve_pkg.sv rtl/rate/gve_rate_pkg.sv rtl/dec/gve_dec_pkg.sv $(COMMON_SOURCES) \
	rtl/dec/gve_dec_sfifo.sv $(FIFO_CHECK_SOURCES) dv/formal/gve_dec_sfifo_check.sv dv/formal/gve_dec_sfifo_bind.sv \
	dv/formal/tb_gve_dec_sfifo.sv

common_ram_sp_TOP := tb_gve_ram_sp
common_ram_sp_SOURCES := $(COMMON_SOURCES) dv/unit/common/tb_gve_ram_sp.sv

common_ram_1r1w_TOP := tb_gve_ram_1r1w
common_ram_1r1w_SOURCES := $(COMMON_SOURCES) dv/unit/common/tb_gve_ram_1r1w.sv

UNIT_TESTS := common_fifo_d5 common_fifo_d8 common_skid common_ram_sp common_ram_1r1w unit_dec_sfifo
MODEL_TESTS := model xfm_scipy_check rd_check
SCRIPT_TESTS := runner_check
HARD_UNIT_TESTS := unit_xfm unit_xfm_scan unit_inv unit_cabac unit_cabac_ff_carry unit_nbr unit_intra unit_presel \
	unit_presel_worst unit_bin unit_regs unit_regs_push_range unit_fetch unit_fetch_cand_seed4 unit_rate \
	unit_rate_inter_ahead unit_rate_lane unit_pack
TOP_TESTS := top_intra_dc8 top_partial_ctu top_reset_first_cycle top_reset_mid_traffic top_two_instances \
	top_ring_full top_abort_mid_frame top_axi_error_read top_axi_error_write \
	top_coder_rate top_carry_chain top_reset_mid_read top_reset_mid_write
TOP_TESTS += top_full_decision top_cycles_qp_sweep top_slow_fetch_preselect top_slice_start_reset \
	top_bank_snapshot_check top_regen_cost_check
TOP_TESTS += top_inter_basic top_inter_decision top_inter_latency_sweep top_inter_stream_timing \
	top_inter_regen_quadrant top_cycles_inter top_cycles_inter_motion top_queued_packet_held \
	top_abort_during_hold top_reset_mid_packet top_malformed_packet
TOP_TESTS += top_two_instances_inter top_ring_full_inter
TOP_TESTS += top_presel_slow_two top_abort_repeat_two
TOP_TESTS += top_intra32_modes top_carry_chain_mid top_abort_owed_beats top_abort_owed_response
TOP_TESTS += top_stop_quadrant top_stop_many_inter32 top_stop_equal_cost top_stop_abort top_flat_intra
TOP_TESTS += top_job_gap top_random_traffic top_push_at_reset_edge top_intra_candidate_rule top_plane_wrap
MUTANT_TESTS := mutants_units
COVERAGE_UNIT_TESTS := $(UNIT_TESTS) $(HARD_UNIT_TESTS)
FORMAL_TESTS := formal
TB_BUILD_TESTS := tb_build
# Every registered test, which the test scripts also read, and the set that make test runs
export REGISTERED_TESTS := $(MUTANT_TESTS) $(UNIT_TESTS) $(MODEL_TESTS) $(SCRIPT_TESTS) $(HARD_UNIT_TESTS) \
	$(FORMAL_TESTS) $(TB_BUILD_TESTS) $(TOP_TESTS)
TESTS := $(REGISTERED_TESTS)
# Start order of make test, longest first: the mutant step, then the top-level
# builds with the unit tests beside them, then the top-level tests. The tests
# not named here follow in the registered order.
export TEST_ORDER := mutants_units tb_build unit_fetch unit_presel unit_inv unit_nbr formal model unit_xfm \
	unit_rate_lane unit_bin unit_cabac unit_xfm_scan unit_cabac_ff_carry unit_pack unit_intra \
	top_intra_dc8 top_cycles_qp_sweep top_full_decision top_presel_slow_two top_inter_decision top_cycles_inter \
	top_cycles_inter_motion \
	top_partial_ctu top_slow_fetch_preselect top_inter_latency_sweep top_bank_snapshot_check top_two_instances \
	top_ring_full top_slice_start_reset top_two_instances_inter top_inter_regen_quadrant top_inter_stream_timing
ifneq ($(filter-out $(REGISTERED_TESTS),$(TEST_ORDER)),)
$(error TEST_ORDER names tests that are not registered: $(filter-out $(REGISTERED_TESTS),$(TEST_ORDER)))
endif

VERILATOR_LINT_FLAGS := --lint-only -Wall --quiet
SLANG_FLAGS := -q -Wextra -Werror
# Line, branch and user coverage. The unit testbenches are always built with
# it, and make test checks their lines and branches (coverage_units). The
# top-level testbenches get it only with COVERAGE=1, because they then build
# several times as long; make coverage turns it on, and make test COVERAGE=1
# gathers the data that make coverage then merges without a rerun.
COVERAGE ?= 0
UNIT_COVERAGE ?= 1
COVERAGE_DATA := $(BUILD)/coverage/data
COVERAGE_BUILD_FLAGS := --coverage-line --coverage-user dv/coverage/testbench.vlt
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE) $(UNIT_COVERAGE)),$(COVERAGE_BUILD_FLAGS))
TB_COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),$(COVERAGE_BUILD_FLAGS))
coverage_file = $(if $(COVERAGE_FLAGS),+verilator+coverage+file+$(COVERAGE_DATA)/$(1).dat)
tb_coverage_file = $(if $(TB_COVERAGE_FLAGS),+verilator+coverage+file+$(COVERAGE_DATA)/$(1).dat)
ifneq ($(COVERAGE_FLAGS),)
$(shell mkdir -p $(COVERAGE_DATA))
endif

SIM_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -j $(BUILD_JOBS) $(COVERAGE_FLAGS)
SIM_RUN_FLAGS := +verilator+seed+$(SEED) +verilator+rand+reset+2

# Sources that Verible formats: modules, included files and hand-written Verilog
FORMAT_SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.v' 2>/dev/null)

.PHONY: all lint elab test coverage format-check clean
.PHONY: $(addprefix lint-verilator-,$(LINT_TOPS)) $(addprefix lint-slang-,$(LINT_TOPS))
.PHONY: $(addprefix elab-,$(LINT_TOPS)) $(addprefix test-,$(UNIT_TESTS))

all: lint elab test

# Lint every shipped top with both tools
lint: $(addprefix lint-verilator-,$(LINT_TOPS)) $(addprefix lint-slang-,$(LINT_TOPS))

$(addprefix lint-verilator-,$(LINT_TOPS)): lint-verilator-%:
	@echo "lint: verilator $*"
	@$(VERILATOR) $(VERILATOR_LINT_FLAGS) $(LINT_WAIVERS) -f $(MACRO_LIST) -f $(RTL_LIST) --top-module $*

$(addprefix lint-slang-,$(LINT_TOPS)): lint-slang-%:
	@echo "lint: slang $*"
	@$(SLANG) $(SLANG_FLAGS) -f $(MACRO_LIST) -f $(RTL_LIST) --top $*

# Elaborate every shipped top in Yosys
elab: $(addprefix elab-,$(LINT_TOPS))

$(addprefix elab-,$(LINT_TOPS)): elab-%:
	@dv/scripts/elab.sh $* $(BUILD)/elab $(MACRO_LIST) $(RTL_LIST)

# Run every registered test and count the results. It ends with the coverage
# check of the tests that ran with coverage: the unit tests' lines and branches
# (coverage_units), or with COVERAGE=1 all lines, branches and cover points
# (coverage). A passing run with COVERAGE=1 also marks its data complete, so
# that make coverage can merge it without a rerun.
test:
	@rm -rf $(COVERAGE_DATA) $(COVERAGE_STAMP)
	@mkdir -p $(COVERAGE_DATA)
	@BUILD=$(BUILD) MAKE="$(MAKE)" FINAL_TESTS="$(if $(TB_COVERAGE_FLAGS),coverage,$(if $(COVERAGE_FLAGS),coverage_units))" \
		dv/scripts/run_tests.sh $(KNOWN_ISSUES) $(TESTS); status=$$?; \
		$(if $(TB_COVERAGE_FLAGS),[ $$status -eq 0 ] && touch $(COVERAGE_STAMP);) exit $$status

# Check the lines and branches that the unit tests of this make test reached
.PHONY: test-coverage_units test-coverage
test-coverage_units:
	@BUILD=$(BUILD) COVERAGE_SCOPE=units dv/scripts/coverage.sh $(KNOWN_ISSUES) $(COVERAGE_UNIT_TESTS)

# Check all lines, branches and cover points that the tests of this make test reached
test-coverage:
	@BUILD=$(BUILD) COVERAGE_SCOPE=run dv/scripts/coverage.sh $(KNOWN_ISSUES) $(COVERAGE_TESTS)

# Merge the coverage of the simulated tests, running them first if needed
COVERAGE_STAMP := $(BUILD)/coverage/complete
COVERAGE_TESTS := $(filter-out $(MUTANT_TESTS) $(MODEL_TESTS) $(SCRIPT_TESTS) $(FORMAL_TESTS) $(TB_BUILD_TESTS),$(TESTS))

coverage:
	@BUILD=$(BUILD) MAKE="$(MAKE)" COVERAGE=1 dv/scripts/coverage.sh $(KNOWN_ISSUES) $(COVERAGE_TESTS)

$(addprefix test-,$(UNIT_TESTS)): test-%:
	@mkdir -p $(BUILD)/unit/$*
	@echo "$*: building $($*_TOP)"
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(BUILD)/unit/$* -o sim --top-module $($*_TOP) \
		$($*_FLAGS) -f $(MACRO_LIST) $($*_SOURCES) > $(BUILD)/unit/$*/build.log 2>&1 \
		|| { cat $(BUILD)/unit/$*/build.log; echo "FAIL $*: build"; exit 1; }
	@echo "$*: running"
	@$(BUILD)/unit/$*/sim $(SIM_RUN_FLAGS) $(call coverage_file,$*)

# Reference model and its checks
include dv/model/model.mk

.PHONY: test-model test-xfm_scipy_check test-rd_check
test-model: model-test
test-xfm_scipy_check: xfm-scipy-check
test-rd_check: rd-check

# Check the test runner's reading of figure lines on made-up logs
.PHONY: test-runner_check
test-runner_check:
	@BUILD=$(BUILD) dv/scripts/run_tests_check.sh

# Top-level testbench, which links the reference model library
include dv/tb/tb.mk

$(addprefix test-,$(TOP_TESTS)): test-%:
	@$(MAKE) --no-print-directory $(subst _,-,$*)

# Unit testbenches
include dv/unit/xfm/xfm.mk
include dv/unit/inv/inv.mk
include dv/unit/cabac/cabac.mk
include dv/unit/nbr/nbr.mk
include dv/unit/intra/intra.mk
include dv/unit/presel/presel.mk
include dv/unit/bin/bin.mk
include dv/unit/regs/regs.mk
include dv/unit/fetch/fetch.mk
include dv/unit/rate/rate.mk
include dv/unit/pack/pack.mk

.PHONY: test-unit_xfm test-unit_xfm_scan test-unit_inv test-unit_cabac test-unit_cabac_ff_carry test-unit_nbr \
	test-unit_intra test-unit_presel test-unit_presel_worst test-unit_bin test-unit_regs test-unit_regs_push_range \
	test-unit_fetch test-unit_fetch_cand_seed4 test-unit_rate test-unit_rate_inter_ahead test-unit_rate_lane test-unit_pack \
	test-prebuild
test-unit_xfm: unit-xfm
test-unit_xfm_scan: unit-xfm-scan
test-unit_inv: unit-inv
test-unit_cabac: unit-cabac
test-unit_cabac_ff_carry: unit-cabac-ff-carry
test-unit_nbr: unit-nbr
test-unit_intra: unit-intra
test-unit_presel: unit-presel
test-unit_presel_worst: unit-presel-worst
test-unit_bin: unit-bin
test-unit_regs: unit-regs
test-unit_regs_push_range: unit-regs-push-range
test-unit_fetch: unit-fetch
test-unit_rate: unit-rate
test-unit_rate_inter_ahead: unit-rate-inter-ahead
test-unit_rate_lane: unit-rate-lane
test-unit_pack: unit-pack

# Compile the unit testbenches at -O0. A unit run takes seconds while its
# build takes minutes, and the mutant copies rebuild them for every row.
UNIT_COMPILER := $(CURDIR)/dv/scripts/unoptimized_cxx.sh
$(addprefix test-,$(UNIT_TESTS) $(HARD_UNIT_TESTS) unit_fetch_cand unit_fetch_src) $(REGS_BUILD)/sim $(RATE_BUILD)/sim \
	$(FETCH_BUILD)/cand/sim: export OBJCACHE := $(UNIT_COMPILER)

# Run one of the two fetch testbenches, for the mutant rows that it kills alone
.PHONY: test-unit_fetch_cand test-unit_fetch_src
test-unit_fetch_cand test-unit_fetch_src: test-unit_fetch_%: $(FETCH_BUILD)/%/sim
	@echo "unit-fetch: running the $* testbench (seed $(FETCH_SEED))"
	@$(FETCH_BUILD)/$*/sim +seed=$(FETCH_SEED) +verilator+seed+$(FETCH_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_fetch_$*) | tee $(FETCH_BUILD)/$*.log
	@grep -q "^PASS tb_gve_fetch_$*" $(FETCH_BUILD)/$*.log || { echo "FAIL unit-fetch: $* testbench"; exit 1; }

# Run the candidate testbench at a second seed too, because its cases draw
# their release points, frees and stalls at random
FETCH_SECOND_SEED := 4

test-unit_fetch_cand_seed4: $(FETCH_BUILD)/cand/sim
	@echo "unit-fetch: running the cand testbench (seed $(FETCH_SECOND_SEED))"
	@$(FETCH_BUILD)/cand/sim +seed=$(FETCH_SECOND_SEED) +verilator+seed+$(FETCH_SECOND_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_fetch_cand_seed4) | tee $(FETCH_BUILD)/cand_seed4.log
	@grep -q "^PASS tb_gve_fetch_cand" $(FETCH_BUILD)/cand_seed4.log \
		|| { echo "FAIL unit-fetch: cand testbench at seed $(FETCH_SECOND_SEED)"; exit 1; }

# Mutants: draw once, then run every row or the rows of the units in CI
MUTANT_SEED ?= 20261220
MUTANT_DRAW_COUNT ?= 30
MUTANT_UNITS_CI := cabac xfm inv common nbr intra regs rate pack fetch dec
MUTANT_UNITS_TOP := dec regs bin pack
MUTANT_ID ?= M16

.PHONY: mutants-draw mutants mutants-top mutant-eqy mutant-seq test-mutants_units

mutants-draw:
	@$(PYTHON) dv/mutants/draw_mutants.py --seed $(MUTANT_SEED) --count $(MUTANT_DRAW_COUNT) --table dv/mutants/mutants.tsv

mutants:
	@MUTANT_WORK=$(BUILD)/mutants dv/mutants/run_mutants.sh

test-mutants_units:
	@MUTANT_WORK=$(BUILD)/mutants MUTANT_UNITS="$(MUTANT_UNITS_CI)" MUTANT_SKIP_LISTED=1 dv/mutants/run_mutants.sh

# Rows of the units without a testbench of their own, outside CI
mutants-top:
	@MUTANT_WORK=$(BUILD)/mutants_top MUTANT_UNITS="$(MUTANT_UNITS_TOP)" dv/mutants/run_mutants.sh

mutant-eqy:
	@dv/mutants/eqy_mutant.sh $(MUTANT_ID) $(BUILD)/mutants/eqy

# Sequential equivalence of one row from equal initial states, for faults that eqy's register matching cannot take
mutant-seq:
	@dv/mutants/seq_mutant.sh $(MUTANT_ID) $(BUILD)/mutants/seq

# Formal proofs, each named by its SymbiYosys file and task
FORMAL_PROOFS := common:fifo_d3 common:fifo_d4 common:skid cabac:range regs:queue regs:abort_bound \
	fetch:axi_drain fetch:axi_bound fetch:axi_rready pack:axi_drain pack:axi_bready sfifo:regions
# Bounded checks too long for CI
FORMAL_LONG := cand:buf_blocks cand:buf_cover

.PHONY: formal test-formal

formal:
	@dv/formal/run_formal.sh $(BUILD)/formal $(FORMAL_PROOFS) $(FORMAL_LONG)

test-formal:
	@dv/formal/run_formal.sh $(BUILD)/formal $(FORMAL_PROOFS)

# Build what several tests share, so that the tests can run side by side. The
# top-level testbenches build under a lock, in the test tb_build.
test-prebuild:
	@$(MAKE) --no-print-directory $(MODEL_LIB) $(MODEL_CLI) $(MODEL_SHARED) $(MODEL_TEST_BIN) $(CABAC_MODEL_LIB) \
		$(REGS_BUILD)/sim $(RATE_BUILD)/sim $(FETCH_BUILD)/cand/sim $(PRESEL_BUILD)/sim_presel tb-cases $(TB_CARRY_SEARCH)

# Build both top-level testbenches side by side on four or more processors
TB_BUILD_PARALLEL := $(shell [ $$(nproc) -ge 4 ] && echo -j2)

.PHONY: test-tb_build
test-tb_build:
	@echo "tb_build: building the top-level testbenches $(if $(TB_BUILD_PARALLEL),side by side,one after the other)"
	@$(MAKE) --no-print-directory $(TB_BUILD_PARALLEL) tb-build
	@echo "PASS tb_build"

# Print a make variable for the scripts
print-%:
	@echo $($*)

# Check the Verible formatting without changing files
format-check:
	@status=0; for file in $(FORMAT_SOURCES); do \
		verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "format: $$file"; status=1; }; \
	done; exit $$status

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------------------
# Synthesis and layout with the OpenROAD flow scripts (outside CI)

FLOW_HOME ?= /opt/orfs/flow
SYN_TOP ?= gve_top
SYN_CORES ?= 2
SYN_KEEP_SIZE ?=
SYN_WORK = $(abspath $(BUILD))/syn/$(SYN_TOP)$(if $(strip $(SYN_KEEP_SIZE)),-keep$(strip $(SYN_KEEP_SIZE)))
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(SYN_TOP)/base
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(SYN_TOP)/base
SYN_LOGS = $(SYN_WORK)/logs/asap7/$(SYN_TOP)/base
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) \
	SYN_TOP=$(SYN_TOP) NUM_CORES=$(SYN_CORES)

.PHONY: synth synth-timing synth-flops pnr

# Synthesize one top and summarize its cells and macros
synth:
	@mkdir -p $(SYN_WORK)
	@echo "synth: $(SYN_TOP), log in $(SYN_WORK)/$@.log"
	@$(SYN_FLOW) synth > $(SYN_WORK)/$@.log 2>&1 \
		|| { tail -40 $(SYN_WORK)/$@.log; echo "FAIL synth $(SYN_TOP)"; exit 1; }
	@$(PYTHON) syn/synth_report.py $(SYN_TOP) $(SYN_REPORTS)/synth_stat.txt $(SYN_RESULTS)/1_2_yosys.v

# Time the synthesized netlist of one top at the slow corner
SYN_PATHS ?= 10

synth-timing:
	@test -f $(SYN_RESULTS)/1_2_yosys.v || { echo "FAIL synth-timing $(SYN_TOP): run make synth first"; exit 1; }
	@libs="$$($(SYN_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
		test -n "$$libs" || { echo "FAIL synth-timing $(SYN_TOP): no Liberty files"; exit 1; }; \
		SYN_TOP=$(SYN_TOP) SYN_PATHS=$(SYN_PATHS) SYN_LIB_FILES="$$libs" \
		SYN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v SYN_SDC=$(abspath syn/constraint.sdc) \
		sta -no_init -no_splash -exit syn/synth_timing.tcl > $(SYN_WORK)/$@.log 2>&1 \
		|| { tail -20 $(SYN_WORK)/$@.log; echo "FAIL synth-timing $(SYN_TOP)"; exit 1; }
	@sed -n '/^synth timing:/,/^Startpoint:/p' $(SYN_WORK)/$@.log | sed '$$d'
	@grep -q "worst setup slack" $(SYN_WORK)/$@.log || { echo "FAIL synth-timing $(SYN_TOP): no slack"; exit 1; }

# List the flip-flops of the synthesized netlist of one top by instance path
SYN_DEPTH ?= 1
SYN_ROWS ?= 40

synth-flops:
	@$(PYTHON) syn/flop_report.py $(SYN_TOP) $(SYN_RESULTS)/1_2_yosys.v $(SYN_REPORTS)/synth_stat.txt \
		$(SYN_DEPTH) $(SYN_ROWS)

# Run the whole flow on one top and summarize timing and routing
pnr:
	@mkdir -p $(SYN_WORK)
	@echo "pnr: $(SYN_TOP), log in $(SYN_WORK)/$@.log"
	@$(SYN_FLOW) finish > $(SYN_WORK)/$@.log 2>&1 \
		|| { tail -40 $(SYN_WORK)/$@.log; echo "FAIL pnr $(SYN_TOP)"; exit 1; }
	@$(PYTHON) syn/pnr_report.py $(SYN_TOP) $(SYN_LOGS)

# Gate-level simulation of the gve_top netlist (outside CI)
include dv/gls/gls.mk
