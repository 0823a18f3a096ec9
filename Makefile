# Spreadwing-BDM build and verification

BUILD ?= small
SEED ?= 11
JOBS ?= $(shell nproc)
MUTANT_JOBS ?= 4
PYTHON ?= python3
OUT := build/$(BUILD)

ifeq ($(BUILD),small)
  CHANNELS := 8
  DEPTH := 4
else ifeq ($(BUILD),large)
  CHANNELS := 32
  DEPTH := 8
else
  $(error BUILD must be small or large)
endif

RTL_F := rtl/build_$(BUILD).f
CHK_F := rtl/chk/chk.f

# Compiler cache for the Verilator builds, shared with the mutant copies. Paths are hashed
# relative to the tree, so a copy elsewhere hits on the testbench's absolute include path.
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
CCACHE_DIR ?= $(CURDIR)/build/ccache
CCACHE_BASEDIR := $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR

# Every simulation is built with line and user coverage and leaves a coverage.dat in its own
# folder, so make coverage reports from what make test left. Verilator's .cpp grouping is off
# because the groups follow the job count and the file sizes, so one changed line in a mutant
# copy would change every group and defeat the compiler cache. Long functions are split because
# the top-level bench's clocked logic otherwise lands in one 17,000-line function, which alone
# takes gcc about ten CPU minutes and holds up every top-level test.
VERILATOR_BASE_FLAGS := --binary --timing --assert -j $(JOBS) --output-groups 0 --output-split-cfuncs 2000 \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-MULTITOP
VERILATOR_FLAGS := $(VERILATOR_BASE_FLAGS) --coverage-line --coverage-user
SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
  +verilator+coverage+file+coverage.dat

UNITS := $(notdir $(wildcard dv/unit/*))
# Tests on the known-issue list run with the others and must fail with exactly their listed errors.
# A test in both lists counts as a known issue until its line leaves known_issues.txt.
KNOWN_TESTS := $(sort $(shell grep -v '^\#' dv/tests/known_issues.txt 2>/dev/null | cut -d' ' -f1))
TOP_TESTS := $(filter-out $(KNOWN_TESTS),$(shell cat dv/tests/top_tests.txt 2>/dev/null))
# The longest tests start first, so that none of them is left running alone at the end
FIRST_TESTS := $(shell grep -v '^\#' dv/tests/first_tests.txt 2>/dev/null)
TOP_ORDER := $(filter $(TOP_TESTS) $(KNOWN_TESTS),$(FIRST_TESTS)) \
  $(filter-out $(FIRST_TESTS),$(TOP_TESTS) $(KNOWN_TESTS))

.PHONY: all lint test elab mutants unit top tbcheck top-rs synth pnr clean $(addprefix unit-,$(UNITS))

all: lint test elab

# Lint

# The bound checkers are linted with the RTL, so signals that only they read count as used
lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) -f $(CHK_F) --top-module sw_bdm_top
	slang --top sw_bdm_top -f $(RTL_F) -f $(CHK_F) -q

# Structural check

# Every unit is also checked as its own top, which is how unit-by-unit synthesis reads it
ELAB_UNITS := sw_ingest sw_acq sw_demod sw_frame_sync sw_viterbi sw_rs_decoder sw_control

elab:
	mkdir -p $(OUT)
	status=0; \
	for top in sw_bdm_top $(ELAB_UNITS); do \
	  yosys -q -l $(OUT)/elab_$$top.log -p "read_slang -f $(RTL_F) --top $$top --allow-toplevel-iface-ports; \
	    hierarchy -top $$top; proc; flatten; opt_clean; check -assert -noinit; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" || { echo "FAIL elab $$top"; status=1; }; \
	done; \
	test $$status -eq 0

# Proofs

# Tasks run one at a time, and a proof that fails or cannot run still lets the others report
# before the target fails
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))

.PHONY: formal

formal:
	test -n "$(FORMAL_PROOFS)"
	mkdir -p build/formal
	status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  (cd formal && sby -f -j 1 --sequential --prefix ../build/formal/$$proof $$proof.sby) > build/formal/$$proof.log 2>&1 || status=1; \
	  grep -E "DONE|Elapsed clock" build/formal/$$proof.log || echo "FAIL $$proof: no verdict"; \
	done; \
	test $$status -eq 0

# Tests

# The targets of TEST_SIDE run one after another beside the top-level build and tests. Their output
# goes to test_side.log, of which only the verdicts and make's errors are printed.
TEST_SIDE := unit late-sweep

test:
	mkdir -p $(OUT)
	$(MAKE) --no-print-directory -k $(TEST_SIDE) > $(OUT)/test_side.log 2>&1 & side=$$!; \
	  $(MAKE) --no-print-directory top model-compare; status=$$?; \
	  wait $$side || status=1; \
	  grep -h -E '^(PASS|FAIL)|\*\*\*' $(OUT)/test_side.log; \
	  test $$status -eq 0

unit: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	mkdir -p $(OUT)/unit/$*
	if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py --out $(OUT)/unit/$* --seed $(SEED) --channels $(CHANNELS) --depth $(DEPTH); fi
	verilator $(VERILATOR_FLAGS) -Mdir $(OUT)/unit/$*/obj -f $(RTL_F) -f $(CHK_F) -f dv/unit/$*/tb.f \
	  --top-module tb_$* -o tb_$*
	cd $(OUT)/unit/$* && ./obj/tb_$* $(SIM_ARGS) +vectors=. | tee sim.log
	grep -q "^PASS" $(OUT)/unit/$*/sim.log

# Demodulator late sweep in both builds. This build's run reuses the unit test's binary and
# vectors. The other build gets its own binary and the late sweep vectors alone. That binary is
# built without coverage, which no report reads, and without C++ optimization, because the large
# bench's generated files then compile several times faster and the sweep still runs in a minute.
OTHER_BUILD := $(if $(filter small,$(BUILD)),large,small)
LATE_DIR := $(OUT)/unit/demod_late
LATE_BINARY ?= obj/tb_demod
LATE_VECTORS ?= .

.PHONY: late-sweep late-sweep-build late-sweep-run

late-sweep: unit-demod
	$(MAKE) --no-print-directory late-sweep-run LATE_BINARY=../demod/obj/tb_demod LATE_VECTORS=../demod
	$(MAKE) --no-print-directory late-sweep-build late-sweep-run BUILD=$(OTHER_BUILD)

late-sweep-build:
	mkdir -p $(LATE_DIR)
	$(PYTHON) dv/unit/demod/gen.py --out $(LATE_DIR) --seed $(SEED) --channels $(CHANNELS) \
	  --depth $(DEPTH) --late-sweep-only
	verilator $(VERILATOR_BASE_FLAGS) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -Mdir $(LATE_DIR)/obj -f $(RTL_F) -f $(CHK_F) -f dv/unit/demod/tb.f --top-module tb_demod -o tb_demod

late-sweep-run:
	mkdir -p $(LATE_DIR)
	cd $(LATE_DIR) && ./$(LATE_BINARY) $(SIM_ARGS) +vectors=$(LATE_VECTORS) +late_sweep > sim.log 2>&1; \
	  grep -h -E "^(PASS|FAIL)" sim.log || echo "FAIL demod late sweep $(BUILD): no verdict"
	grep -q "^PASS" $(LATE_DIR)/sim.log

# Top tests run side by side and are judged against the known-issue list, then the RS cross-check
# reads every test's codewords
top: tbcheck $(OUT)/tb/obj/tb_top
	printf '%s\n' $(TOP_ORDER) | xargs -P $(JOBS) -I{} $(MAKE) --no-print-directory run-top-{} SHORT=1 > /dev/null; \
	  $(PYTHON) dv/verdict.py top $(OUT)/tests $(TOP_TESTS) $(KNOWN_TESTS)
	$(MAKE) --no-print-directory top-rs

# The firmware layer goes into the testbench through DPI-C. Verilator builds it as C++, so it is
# also compiled once as C99 here.
TB_C_SOURCES := sw/src/sw_bdm_fw.c dv/tb/tb_fw.c
TB_CFLAGS := -CFLAGS -I$(CURDIR)/sw/include
TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f dv/tb/*.c sw/include/*.h sw/src/*.c)

# The top-level bench's C++ is compiled in a second step. Verilator keeps its memory through a
# build that it runs itself, and this frees it before gcc starts.
TB_VERILATE_FLAGS := $(filter-out --binary,$(VERILATOR_FLAGS)) --main --exe

$(OUT)/tb/obj/tb_top: $(shell cat rtl/*.f rtl/*/*.f 2>/dev/null | grep '\.sv') $(TB_SOURCES)
	mkdir -p $(OUT)/tb
	$(CC) -std=c99 -Wall -Wextra -Werror -pedantic -Isw/include -fsyntax-only sw/src/sw_bdm_fw.c
	verilator $(TB_VERILATE_FLAGS) $(TB_CFLAGS) -Mdir $(OUT)/tb/obj -f $(RTL_F) -f $(CHK_F) -f dv/tb/tb.f \
	  $(TB_C_SOURCES) --top-module tb_top -o tb_top
	$(MAKE) -C $(OUT)/tb/obj -f Vtb_top.mk -j $(JOBS) tb_top

LONG_TESTS := $(shell grep -v '^\#' dv/tests/long_tests.txt 2>/dev/null)

# Static pattern, because make does not apply pattern rules to phony targets
$(addprefix top-,$(TOP_TESTS) $(KNOWN_TESTS) $(LONG_TESTS)): top-%: $(OUT)/tb/obj/tb_top
	$(MAKE) --no-print-directory run-top-$*

# The chain tests run one or two rounds per channel in make test and four by name (chain_coarse eight,
# coarse_window and rotation_early_link every case of their files, carrier_handover the cases its
# file marks and then all, weak_next one round of its four)
SHORT_ARGS_chain_runs := +rounds=2
SHORT_ARGS_chain_runs_end := +rounds=1
SHORT_ARGS_chain_carrier := +rounds=1
SHORT_ARGS_chain_windows := +rounds=1
SHORT_ARGS_chain_run_window := +rounds=1
SHORT_ARGS_chain_coarse := +rounds=2
SHORT_ARGS_coarse_window := +rounds=1
SHORT_ARGS_rotation_early_link := +rounds=1
SHORT_ARGS_carrier_handover := +short
SHORT_ARGS_weak_next := +rounds=1

# A statistical test runs shorter in make test and in full by name (make top-<name>)
SHORT_ARGS_toa_rms := +bursts=16
SHORT_ARGS_toa_offset := +bursts=16
SHORT_ARGS_late_4db := +rounds=3
SHORT_ARGS_chain_sweep := +short
SHORT_ARGS_holdoff_spacing := +pairs=2
SHORT_ARGS_constant_payload := +short
SHORT_ARGS_constant_edge := +bursts=16
SHORT_ARGS_esn0_offset := +rounds=1 +drawn=4
SHORT_ARGS_late_esn0_short := +bursts=64
SHORT_ARGS_late_rotation := +bursts=48
SHORT_ARGS_esn0_hdr_offset := +bursts=16
SHORT_ARGS_late_rotation_noise := +bursts=64
SHORT_ARGS_uw_block_miss := +rounds=1 +bursts=128
SHORT_ARGS_esn0_short_offset := +bursts=64
SHORT_ARGS_esn0_hdr_fail := +bursts=32
SHORT_ARGS_rotation_late_6db := +bursts=48

# Runs a test on the binary as it is, so that parallel runs never rebuild it. A test that reads its
# cases takes them from dv/tests/cases/<test>.txt, and uw_block_miss its fixed late bursts from
# dv/tests/cases/uw_block_late.txt.
run-top-%:
	mkdir -p $(OUT)/tests/$*
	cd $(OUT)/tests/$* && $(CURDIR)/$(OUT)/tb/obj/tb_top $(SIM_ARGS) $(if $(SHORT),$(SHORT_ARGS_$*)) \
	  +cases=$(CURDIR)/dv/tests/cases +test=$* > sim.log 2>&1; tail -3 sim.log
	grep -q "^PASS" $(OUT)/tests/$*/sim.log

# Testbench models against the NumPy model, before any RTL is involved
$(OUT)/tbcheck/obj/tb_model_check: $(TB_SOURCES)
	mkdir -p $(OUT)/tbcheck
	verilator $(VERILATOR_FLAGS) $(TB_CFLAGS) -Mdir $(OUT)/tbcheck/obj -f dv/tb/model_check.f \
	  $(TB_C_SOURCES) --top-module tb_model_check -o tb_model_check

tbcheck: $(OUT)/tbcheck/obj/tb_model_check
	cd $(OUT)/tbcheck && ./obj/tb_model_check $(SIM_ARGS) > sim.log
	$(PYTHON) dv/model/check_tb.py $(OUT)/tbcheck | tee $(OUT)/tbcheck/check.log
	grep -q "^PASS" $(OUT)/tbcheck/check.log

# Every codeword the testbench encoded, checked once because galois takes long to load
top-rs:
	cat $(OUT)/tbcheck/codewords.txt $(addsuffix /codewords.txt,$(addprefix $(OUT)/tests/,$(TOP_TESTS) $(KNOWN_TESTS))) \
	  > $(OUT)/codewords.txt
	$(PYTHON) dv/model/check_rs.py $(OUT)/codewords.txt --decodes $(OUT)/tbcheck/decodes.txt | tee $(OUT)/rs.log
	grep -q "^PASS" $(OUT)/rs.log

# Packet error rate

# Every point runs the top-level testbench on all channels at one inner rate and Es/N0, then the
# floating-point receiver demodulates the same samples. Points are rate_qdb, Es/N0 in 0.25 dB.
PER_BURSTS ?= 96
PER_JOBS ?= 3
PER_POINTS ?= $(foreach q,8 12 16 20 24,0_$(q)) $(foreach q,10 12 14 16 20,1_$(q)) \
  $(foreach q,14 16 18 20 24,2_$(q)) $(foreach q,18 20 22 24 28,3_$(q)) $(foreach q,22 24 26 28 32,4_$(q))
PER_OUT := $(OUT)/per
# Two points per inner rate, one either side of its 1 % crossing with a margin for the scatter of
# both receivers, for the release figure at 200 bursts a point (make per-bracket)
PER_BRACKET := 0_12 0_16 1_14 1_18 2_18 2_22 3_22 3_27 4_24 4_29

.PHONY: per per-bracket model-compare

per-bracket:
	$(MAKE) --no-print-directory per PER_POINTS="$(PER_BRACKET)" PER_BURSTS=200

per: $(OUT)/tb/obj/tb_top
	rm -rf $(PER_OUT) && mkdir -p $(PER_OUT)
	printf '%s\n' $(PER_POINTS) | xargs -P $(PER_JOBS) -I{} $(MAKE) --no-print-directory run-per-{}; \
	  status=$$?; \
	  $(PYTHON) dv/model/per.py per $(addprefix $(PER_OUT)/,$(PER_POINTS)) --out $(PER_OUT)/results.txt && \
	  test $$status -eq 0

run-per-%:
	mkdir -p $(PER_OUT)/$*
	cd $(PER_OUT)/$* && $(CURDIR)/$(OUT)/tb/obj/tb_top +verilator+rand+reset+2 +verilator+seed+$(SEED)$(subst _,,$*) \
	  +test=per +rate=$(word 1,$(subst _, ,$*)) +esn0=$(word 2,$(subst _, ,$*)) +bursts=$(PER_BURSTS) > sim.log 2>&1; \
	  grep -h "^PER\|^PASS\|^FAIL" sim.log
	grep -q "^PASS" $(PER_OUT)/$*/sim.log

# The block against the floating-point receiver on the noisy bursts these tests dumped. The hold-off
# tests dump only good bursts, each behind a failed one, and compare all of them.
MODEL_TESTS := per_short sweep late_window late_4db
MODEL_ALL_TESTS := holdoff_hdr_fail holdoff_uw_miss holdoff_truncated holdoff_6db \
  holdoff_edge chain_sweep holdoff_spacing

model-compare:
	for test in $(MODEL_TESTS) $(MODEL_ALL_TESTS); do \
	  scope=--noisy-only; \
	  case " $(MODEL_ALL_TESTS) " in *" $$test "*) scope= ;; esac; \
	  $(PYTHON) dv/model/per.py counts $$scope $(OUT)/tests/$$test > $(OUT)/tests/$$test/model.log 2>&1; \
	done
	$(PYTHON) dv/verdict.py model $(OUT)/tests $(MODEL_TESTS) $(MODEL_ALL_TESTS)

# The chain tests dump their good bursts for model-compare like the hold-off tests, and
# constant_payload dumps every burst
MODEL_ALL_TESTS += chain_runs chain_runs_end chain_carrier chain_windows chain_run_window chain_coarse \
  constant_payload constant_edge carrier_handover weak_next

# Coverage

# A test's coverage data is current when no source of its simulation is newer. Only the units and
# top-level tests without current data run again, the units beside the top-level tests, and a
# failing test does not stop the run because the report names it and fails on it.
STALE = test ! -f $(1)/coverage.dat || test -n "$$(find $(2) -newer $(1)/coverage.dat -print -quit)"

.PHONY: coverage

coverage:
	mkdir -p $(OUT)
	units=; \
	  for unit in $(UNITS); do \
	    if $(call STALE,$(OUT)/unit/$$unit,rtl dv/unit/$$unit); then units="$$units unit-$$unit"; fi; \
	  done; \
	  tests=; \
	  for test in $(filter $(TOP_TESTS),$(TOP_ORDER)); do \
	    if $(call STALE,$(OUT)/tests/$$test,rtl dv/tb); then tests="$$tests $$test"; fi; \
	  done; \
	  echo "Rerun for coverage:$${units:- no unit}$${tests:-, no top-level test}"; \
	  if [ -n "$$units" ]; then $(MAKE) --no-print-directory -k $$units > $(OUT)/coverage_units.log 2>&1 & fi; \
	  if [ -n "$$tests" ]; then \
	    $(MAKE) --no-print-directory $(OUT)/tb/obj/tb_top > $(OUT)/coverage_top.log 2>&1; \
	    printf '%s\n' $$tests | xargs -P $(JOBS) -I{} $(MAKE) --no-print-directory run-top-{} >> $(OUT)/coverage_top.log 2>&1; \
	  fi; \
	  wait
	$(PYTHON) dv/coverage/report.py --out $(OUT) --exclusions dv/coverage/exclusions --depth $(DEPTH) \
	  --units $(UNITS) --tests $(TOP_TESTS)

# Synthesis and layout on ASAP7 with the OpenROAD flow (SYN_TOP may name one unit instead)

FLOW_HOME ?= /opt/orfs/flow
SYN_TOP ?= sw_bdm_top
SYN_WORK ?= $(OUT)/syn
NUM_CORES ?= 4
SYN_SOURCES = $(abspath $(shell slang --parse-only -q -f rtl/sw_bdm.f \
  rtl/common/sw_macro_sp.sv rtl/common/sw_macro_1r1w.sv --Mmodule /dev/stdout))
ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(SYN_WORK)) \
  SW_ROOT=$(CURDIR) SW_TOP=$(SYN_TOP) SW_CHANNELS=$(CHANNELS) SW_DEPTH=$(DEPTH) BUILD=$(BUILD) \
  SW_VERILOG_FILES="$(SYN_SOURCES)" NUM_CORES=$(NUM_CORES)

synth:
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_timing

# make pnr BUILD=small is the layout of the whole small build, for a machine with well over 24 GB.
# Ours route about 60,000 cells in 18 GB, so we lay out sw_uw_correlator (large), sw_esn0 and
# sw_ingest (small) alone with SYN_TOP instead (Synthesis and timing, Layout).
pnr:
	$(ORFS) finish
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=6_signoff

# Netlist simulation, outside CI, on the netlist that make synth left for the same BUILD and
# SYN_TOP. Verilator has no sequential UDPs, so gls takes the flops from the flow's dff.v and skips
# the UDP definitions in the combinational cell files. gls-reset runs in Icarus, which reads the
# cell models as they are.
GLS_TEST ?= clean
GLS_RESET_CYCLES ?= 8
GLS_NETLIST ?= $(SYN_WORK)/results/asap7/$(SYN_TOP)_$(BUILD)/base/1_2_yosys.v
GLS_CHECKPOINT ?= $(SYN_WORK)/results/asap7/$(SYN_TOP)_$(BUILD)/base/1_1_yosys_canonicalize.rtlil
CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_UDPS := altos_latch_ altos_latch_r_ altos_latch_s_ altos_latch_sr_0 altos_latch_sr_1 altos_dff_ \
  altos_dff_err_ altos_dff_r_ altos_dff_r_err_ altos_dff_s_ altos_dff_s_err_ altos_dff_sr_0 \
  altos_dff_sr_1 altos_dff_sr_err_
GLS_CELLS := $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(CELL_MODELS)/*RVT*.v)) \
  $(CELL_MODELS)/dff.v dv/gls/sw_gls_dff.v $(CELL_MODELS)/empty.v

.PHONY: gls gls-reset

# Verilator inlines every cell instance into its module, and on our netlists the time this takes
# grows with about the cube of the cell count (4 s for 19,000 cells, 2 min for 61,000), so the
# whole block never got through it. Yosys flattens the cells into the netlist's own modules first.
# Its parser does not take the conditional paths of the cells' specify blocks, which carry no
# function, so it reads copies without them.
$(OUT)/gls/netlist.v: $(GLS_NETLIST) dv/gls/sw_gls_dff.v
	mkdir -p $(OUT)/gls/cells
	for cells in $(filter $(CELL_MODELS)/%,$(GLS_CELLS)); do \
	  sed '/^\s*specify/,/^\s*endspecify/d' $$cells > $(OUT)/gls/cells/$$(basename $$cells); done
	yosys -q -l $(OUT)/gls/flatten.log -p "read_verilog $(addprefix -D_udp_def_,$(GLS_UDPS)) \
	  $(OUT)/gls/cells/*.v dv/gls/sw_gls_dff.v; read_verilog -lib syn/models/sw_fake_macros.v; \
	  read_verilog $(GLS_NETLIST); hierarchy -top $(SYN_TOP); proc; flatten -noscopeinfo; opt_clean -purge; \
	  write_verilog -noattr $@"

# The C++ is built in a second step, so that Verilator's 6 GB are free while it compiles, and at
# -O0, which needs about a fifth of the CPU time of -O1 on these netlists.
$(OUT)/gls/obj/tb_top: $(OUT)/gls/netlist.v syn/models/sw_fake_macros.v $(TB_SOURCES)
	verilator --main --exe --timing --assert -j $(JOBS) --output-groups 0 --output-split-cfuncs 2000 \
	  --x-assign unique --x-initial unique --stats --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  -Wno-PINNOTFOUND -DSW_GLS $(TB_CFLAGS) -Mdir $(OUT)/gls/obj -GNumChannels=$(CHANNELS) -GMaxDepth=$(DEPTH) \
	  syn/models/sw_fake_macros.v $(OUT)/gls/netlist.v -f dv/tb/tb.f $(TB_C_SOURCES) \
	  --top-module tb_top -o tb_top
	$(MAKE) -C $(OUT)/gls/obj -f Vtb_top.mk -j $(JOBS) OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 tb_top

gls: $(OUT)/gls/obj/tb_top
	mkdir -p $(OUT)/gls/$(GLS_TEST)
	cd $(OUT)/gls/$(GLS_TEST) && $(CURDIR)/$(OUT)/gls/obj/tb_top +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +seed=$(SEED) +test=$(GLS_TEST) > sim.log 2>&1; tail -3 sim.log
	grep -q "^PASS" $(OUT)/gls/$(GLS_TEST)/sim.log

# A unit's netlist from the whole block's synthesis, behind the interfaces of its RTL module
# (dv/gls/<unit>), under the unit's own bench. Only the unit's modules are taken from the netlist.
GLS_UNITS := $(patsubst dv/gls/%/,%,$(wildcard dv/gls/*/))
GLS_INSTANCE_vit := u_viterbi
GLS_INSTANCE_rs := u_rs_decoder
GLS_INSTANCE_demod := u_demod
GLS_INSTANCE_fsync := u_frame_sync
GLS_UNIT_PACKAGES := rtl/pkg/sw_pkg.sv rtl/pkg/sw_demod_pkg.sv rtl/pkg/sw_fsync_pkg.sv rtl/pkg/sw_ctx_pkg.sv \
  $(filter-out rtl/pkg/%,$(wildcard rtl/*/sw_*_pkg.sv))

.PHONY: $(addprefix gls-unit-,$(GLS_UNITS))

$(addprefix gls-unit-,$(GLS_UNITS)): gls-unit-%: $(GLS_NETLIST)
	mkdir -p $(OUT)/gls_unit/$*
	awk '/^\(\*/{next} /^module /{keep = index($$0, "$$sw_bdm_top.$(GLS_INSTANCE_$*)") > 0} keep' $(GLS_NETLIST) \
	  > $(OUT)/gls_unit/$*/netlist.v
	if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py --out $(OUT)/gls_unit/$* --seed $(SEED) \
	  --channels $(CHANNELS) --depth $(DEPTH); fi
	verilator --binary --timing --assert -j $(JOBS) --output-groups 0 --x-assign unique --x-initial unique \
	  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style $(addprefix -D_udp_def_,$(GLS_UDPS)) \
	  -DSW_NUM_CHANNELS=$(CHANNELS) -GNumChannels=$(CHANNELS) -GMaxDepth=$(DEPTH) -Mdir $(OUT)/gls_unit/$*/obj \
	  $(GLS_CELLS) syn/models/sw_fake_macros.v $(OUT)/gls_unit/$*/netlist.v $(GLS_UNIT_PACKAGES) -f rtl/if/if.f \
	  $(wildcard dv/gls/$*/*.sv) -f dv/unit/$*/tb.f --top-module tb_$* -o tb_$*
	cd $(OUT)/gls_unit/$* && ./obj/tb_$* +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
	  +vectors=. > sim.log 2>&1; tail -3 sim.log
	grep -q "^PASS" $(OUT)/gls_unit/$*/sim.log

# The reset test runs the netlist from X in Icarus with the platform's cell models, with every
# valid low and every ready high, and checks every output at the end of reset and while idle after
# it. A data output given in GLS_RESET_QUALIFY is checked only while its valid is high. Yosys
# simulates the RTL through one reset cycle from x, and the register bits that this leaves known
# are the ones the RTL's reset sets. Each of them must leave reset in the netlist with that value.
# Synthesis re-encodes the state machines it finds, so the flow's first FSM pass runs again on its
# checkpoint and writes the encoding that the verdict decodes those registers with.
GLS_RESET_QUALIFY_sw_bdm_top := m_axis_tdata_o=m_axis_tvalid_o
GLS_RESET_QUALIFY_sw_ingest := $(addsuffix =acq.sample_valid,acq.sample acq.sample_channel acq.sample_count) \
  $(addsuffix =issue.valid,$(addprefix issue.,channel first flush base_count samples init ctx)) \
  events.channel=events.valid acq.rearm_at=acq.rearm_known
GLS_RESET_QUALIFY_sw_viterbi := $(addsuffix =decoded.valid,$(addprefix decoded.,channel slot marker status first data header)) \
  header.bits=header.ready
GLS_RESET_QUALIFY_sw_control := m_axis_tdata_o=m_axis_tvalid_o report.read_channel=report.read_valid \
  report.release_channel=report.release_valid
GLS_RESET_QUALIFY ?= $(GLS_RESET_QUALIFY_$(SYN_TOP))
GLS_RESET_DIR ?= $(OUT)/gls_reset/$(SYN_TOP)
GLS_RESET_MODELS := $(wildcard $(CELL_MODELS)/*RVT*.v) $(CELL_MODELS)/empty.v syn/models/sw_fake_macros.v

$(GLS_RESET_DIR)/gls_flops.vh: $(GLS_NETLIST) dv/gls/netlist_flops.py
	mkdir -p $(GLS_RESET_DIR)
	$(PYTHON) dv/gls/netlist_flops.py list $(GLS_NETLIST) --top $(SYN_TOP) --out $@ \
	  --harness $(GLS_RESET_DIR)/gls_dut.vh --qualify $(GLS_RESET_QUALIFY)

gls-reset: $(GLS_RESET_DIR)/gls_flops.vh
	yosys -q -l $(GLS_RESET_DIR)/rtl.log -p "read_slang -D SW_MACROS -D SW_NUM_CHANNELS=$(CHANNELS) \
	  -f rtl/sw_bdm.f rtl/common/sw_macro_sp.sv rtl/common/sw_macro_1r1w.sv syn/models/sw_fake_macros.v \
	  --top $(SYN_TOP) --allow-toplevel-iface-ports -G NumChannels=$(CHANNELS) -G MaxDepth=$(DEPTH); \
	  hierarchy -top $(SYN_TOP); proc; flatten; memory_map; \
	  sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -vcd $(GLS_RESET_DIR)/reset.vcd"
	$(PYTHON) dv/gls/netlist_flops.py reference $(GLS_RESET_DIR)/reset.vcd --out $(GLS_RESET_DIR)/reset.txt
	rm -f $(GLS_RESET_DIR)/encodings.txt
	yosys -q -l $(GLS_RESET_DIR)/fsm.log -p "read_rtlil $(GLS_CHECKPOINT); hierarchy -check -top $(SYN_TOP); \
	  proc; check; opt_expr; opt_clean; check; opt -nodffe -nosdff; fsm -encfile $(GLS_RESET_DIR)/encodings.txt"
	touch $(GLS_RESET_DIR)/encodings.txt
	iverilog -g2012 -o $(GLS_RESET_DIR)/sim -s tb_gls_reset -DSW_RESET_CYCLES=$(GLS_RESET_CYCLES) \
	  -I$(GLS_RESET_DIR) $(GLS_RESET_MODELS) $(GLS_NETLIST) dv/gls/tb_gls_reset.sv 2> $(GLS_RESET_DIR)/build.log
	cd $(GLS_RESET_DIR) && vvp -n sim > sim.log; tail -2 sim.log
	$(PYTHON) dv/gls/netlist_flops.py compare $(GLS_RESET_DIR)/flops.txt $(GLS_RESET_DIR)/reset.txt \
	  --unreset $(GLS_RESET_DIR)/unreset.txt --encodings $(GLS_RESET_DIR)/encodings.txt --top $(SYN_TOP) \
	  | tee $(GLS_RESET_DIR)/flops.log
	grep -q "^PASS" $(GLS_RESET_DIR)/sim.log
	grep -q "^PASS" $(GLS_RESET_DIR)/flops.log

# Deliberate one-line faults of dv/mutants/mutants.tsv, each run on its own copy of the tree
MUTANT_UNITS ?= ingest acq demod fsync vit rs ctrl

mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(MUTANT_UNITS)

clean:
	rm -rf build
