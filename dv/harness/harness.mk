OBJ ?= obj
PARAMS ?=
RISCV_GCC ?= riscv64-unknown-elf-gcc
VERILATOR ?= verilator
HARNESS_JOBS ?= 8

HARNESS_DIR := dv/harness
HARNESS_CPP := $(wildcard $(HARNESS_DIR)/*.cpp)
HARNESS_HDR := $(wildcard $(HARNESS_DIR)/*.h)
# the fill allocation monitor is built only when the top declares u_icache_fill_if, and without it
# the harness bounds each allocation by the blocks of its line
HARNESS_FILL_IF := $(shell grep -l 'u_icache_fill_if' rtl/top/nfe_top.sv 2>/dev/null)
HARNESS_SV := $(filter-out $(if $(HARNESS_FILL_IF),,$(HARNESS_DIR)/nfe_fill_monitor.sv),$(wildcard $(HARNESS_DIR)/*.sv))
HARNESS_RTL_F ?= rtl/nfe.f
HARNESS_CHECKERS_F := $(wildcard dv/checkers.f)
HARNESS_RTL_DEPS := $(wildcard rtl/*.f rtl/*/*.sv dv/checkers.f dv/checkers/*.sv)

# -O1 compiles in less than half the time of -O2 and runs about 15 percent slower,
# which the few dozen lines run on a harness do not win back, and the slow path runs once
HARNESS_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# output groups, set to 0 by the mutant runner so that its compiler cache sees one file a compile
HARNESS_GROUPS ?=

# an -O in -CFLAGS would come last and override the levels above. VL_USER_STOP lets the harness
# record which checker failed, for the runs that expect a protocol error
HARNESS_VFLAGS = --cc --exe --build $(call verilator_jobs,$(HARNESS_JOBS)) \
  $(if $(HARNESS_GROUPS),--output-groups $(HARNESS_GROUPS)) \
  --assert --x-assign unique --x-initial unique --top-module nfe_top -Wno-fatal \
  -CFLAGS "-std=c++17 -DVL_USER_STOP -I$(abspath $(HARNESS_DIR))" -MAKEFLAGS "$(HARNESS_OPT)"

$(OBJ)/nfe_harness: $(HARNESS_CPP) $(HARNESS_HDR) $(HARNESS_SV) $(HARNESS_RTL_DEPS) $(HARNESS_DIR)/harness.mk
	@mkdir -p $(OBJ)/harness_build
	$(VERILATOR) $(HARNESS_VFLAGS) $(PARAMS) -Mdir $(OBJ)/harness_build -o $(abspath $@) \
	  -f $(HARNESS_RTL_F) $(addprefix -f ,$(HARNESS_CHECKERS_F)) $(HARNESS_SV) $(abspath $(HARNESS_CPP))

# directed programs
CASE_SRCS := $(wildcard dv/tests/cases/*.S)
CASE_ELFS := $(patsubst dv/tests/cases/%.S,$(OBJ)/cases/%.elf,$(CASE_SRCS))
CASE_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -nostdlib -nostartfiles -static -T dv/tests/cases/link.ld

.PHONY: harness-cases
harness-cases: $(CASE_ELFS)
all: harness-cases

$(OBJ)/cases/%.elf: dv/tests/cases/%.S dv/tests/cases/link.ld dv/tests/cases/case.inc
	@mkdir -p $(@D)
	$(RISCV_GCC) $(CASE_CFLAGS) $< -o $@

# reference-model unit tests, built with the host compiler only
PRED_MODEL_TESTS := pred_model_test pred_model_tage_test pred_model_launch_test pred_model_fuzz

.PHONY: pred-model-tests
pred-model-tests:
	@mkdir -p $(BUILD)/pred_model
	@status=0; for test in $(PRED_MODEL_TESTS); do \
	  $(CXX) -std=c++17 -O1 -I$(HARNESS_DIR) $(HARNESS_DIR)/tests/$$test.cpp $(HARNESS_DIR)/pred_model.cpp \
	    -o $(BUILD)/pred_model/$$test && $(BUILD)/pred_model/$$test > $(BUILD)/pred_model/$$test.log 2>&1 \
	    && echo "$$test: PASS" || { echo "$$test: FAIL (see $(BUILD)/pred_model/$$test.log)"; status=1; }; \
	done; exit $$status

# cases that include shared macros or another case
$(CASE_ELFS): $(wildcard dv/tests/cases/*.inc)
$(OBJ)/cases/walk_asid_race_faults.elf: dv/tests/cases/walk_asid_race.S
