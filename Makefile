# Spreadwing-BDM build and verification

BUILD ?= small
SEED ?= 11
JOBS ?= $(shell nproc)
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

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-MULTITOP
SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

UNITS := $(notdir $(wildcard dv/unit/*))
TOP_TESTS := $(shell cat dv/tests/top_tests.txt 2>/dev/null)

.PHONY: all lint test elab unit top clean $(addprefix unit-,$(UNITS)) $(addprefix top-,$(TOP_TESTS))

all: lint test elab

# Lint

lint:
	verilator --lint-only -Wall -Wno-MULTITOP -f $(RTL_F) --top-module sw_bdm_top
	slang --top sw_bdm_top -f $(RTL_F) -q

# Structural check

elab:
	mkdir -p $(OUT)
	yosys -q -l $(OUT)/elab.log -p "read_slang -f rtl/sw_bdm.f -G NumChannels=$(CHANNELS) -G MaxDepth=$(DEPTH) --top sw_bdm_top; \
	  hierarchy -top sw_bdm_top; proc; flatten; opt_clean; check -assert -noinit; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr"

# Tests

test: unit top

unit: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	mkdir -p $(OUT)/unit/$*
	if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py --out $(OUT)/unit/$* --seed $(SEED) --channels $(CHANNELS) --depth $(DEPTH); fi
	verilator $(VERILATOR_FLAGS) -Mdir $(OUT)/unit/$*/obj -f $(RTL_F) -f $(CHK_F) -f dv/unit/$*/tb.f \
	  --top-module tb_$* -o tb_$*
	cd $(OUT)/unit/$* && ./obj/tb_$* $(SIM_ARGS) +vectors=. | tee sim.log
	grep -q "^PASS" $(OUT)/unit/$*/sim.log

top: $(addprefix top-,$(TOP_TESTS))

$(OUT)/tb/obj/tb_top: $(shell cat rtl/*.f rtl/*/*.f dv/tb/tb.f 2>/dev/null | grep '\.sv')
	mkdir -p $(OUT)/tb
	verilator $(VERILATOR_FLAGS) -Mdir $(OUT)/tb/obj -f $(RTL_F) -f $(CHK_F) -f dv/tb/tb.f \
	  --top-module tb_top -o tb_top

$(addprefix top-,$(TOP_TESTS)): top-%: $(OUT)/tb/obj/tb_top
	mkdir -p $(OUT)/tests/$*
	cd $(OUT)/tests/$* && $(CURDIR)/$(OUT)/tb/obj/tb_top $(SIM_ARGS) +test=$* | tee sim.log
	grep -q "^PASS" $(OUT)/tests/$*/sim.log

clean:
	rm -rf build
