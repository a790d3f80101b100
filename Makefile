OBJ ?= obj
BUILD ?= build
PARAMS ?=
VENV ?= .venv
SPIKE ?= $(abspath $(VENV))/bin/spike
RISCV_GCC ?= riscv64-unknown-elf-gcc
export SPIKE RISCV_GCC

RTL_F := rtl/nfe.f
TOP := nfe_top
SWEEP_ENDS := UOC_SETS=16 UOC_SETS=64 FTQ_DEPTH=16 FTQ_DEPTH=64 TAGE_TABLES=4 TAGE_TABLES=8

# a sweep end at its package default verilates to the same C++ as the default build
# and is not built again
param_default = $(shell sed -n 's/^ *localparam int unsigned $(1) = \([0-9]*\);.*/\1/p' rtl/pkg/nfe_pkg.sv)
end_param = $(word 1,$(subst =, ,$(1)))
end_value = $(word 2,$(subst =, ,$(1)))
SWEEP_BUILDS := $(foreach end,$(SWEEP_ENDS),$(if $(filter $(call param_default,$(call end_param,$(end))),$(call end_value,$(end))),,$(end)))

# a make run without -j gives each Verilator build $(1) jobs of its own, and a parallel make
# lends it its jobserver instead, where $(1) only sets the number of C++ files
verilator_jobs = $(if $(filter -j%,$(MAKEFLAGS)),--output-groups $(1),-j $(1))

SW_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -nostdlib -nostartfiles -ffreestanding -static -O2 -T sw/link.ld
SW_ELFS := sw/calltree.elf sw/smc.elf sw/bb8.elf sw/bb4.elf sw/uoc_half.elf sw/indirect.elf sw/bb4_128.elf \
  sw/bb8_128.elf sw/bb4_200.elf sw/bb4_576.elf sw/bb4_128_mispredict.elf

.PHONY: all sw lint test soak elab sweep sweep-builds builds model spike clean synth pnr formal mutants coverage gates

all: $(OBJ)/nfe_harness sw

include dv/harness/harness.mk
include dv/tb/tb.mk
include dv/tb/prim/prim.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include dv/gates/gates.mk

sw: $(SW_ELFS)

sw/calltree.elf: sw/crt0.S sw/calltree.c sw/link.ld
	$(RISCV_GCC) $(SW_CFLAGS) sw/crt0.S sw/calltree.c -o $@

sw/indirect.elf: sw/crt0.S sw/indirect.c sw/link.ld
	$(RISCV_GCC) $(SW_CFLAGS) sw/crt0.S sw/indirect.c -o $@

sw/%.elf: sw/%.S sw/kernel.inc sw/link.ld
	$(RISCV_GCC) $(SW_CFLAGS) -Isw $< -o $@

spike: $(SPIKE)

$(SPIKE):
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet spike==0.0.5.dev20

# lint: every shipped build, waivers in rtl/lint
LINT_TARGETS := $(addprefix lint-,default $(subst =,_,$(SWEEP_BUILDS)))
lint_value = $(lastword $(subst _, ,$(1)))
lint_param = $(if $(filter default,$(1)),,$(patsubst %_$(call lint_value,$(1)),%,$(1))=$(call lint_value,$(1)))

.PHONY: $(LINT_TARGETS)

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	verilator --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(call lint_param,$*)) rtl/lint/waivers.vlt -f $(RTL_F)
	slang --top $(TOP) $(addprefix -G ,$(call lint_param,$*)) -f $(RTL_F)

# elab: yosys finds no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab.log syn/elab.ys

test: all $(SPIKE)
	dv/run_tests.sh $(OBJ) $(BUILD)

# longer random and directed runs, outside CI
soak: all $(SPIKE)
	dv/run_tests.sh $(OBJ) $(BUILD)_soak soak

# sweep P=NAME V="values": build every value in parallel, then run the sweep tests at each
sweep_obj = $(if $(filter $(call param_default,$(1)),$(2)),$(OBJ),$(OBJ)_$(1)_$(2))
sweep_make = $(MAKE) --no-print-directory $(call sweep_obj,$(1),$(2))/nfe_harness OBJ=$(call sweep_obj,$(1),$(2)) \
  PARAMS=$(if $(filter $(OBJ),$(call sweep_obj,$(1),$(2))),,-G$(1)=$(2)) >$(OBJ)_$(1)_$(2).log 2>&1

sweep: $(SPIKE) sw harness-cases
	@pids=""; $(foreach value,$(V),$(call sweep_make,$(P),$(value)) & pids="$$pids $$!";) \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; \
	if [ $$status -ne 0 ]; then echo "sweep build failed, see $(OBJ)_$(P)_*.log"; echo "0 passed, 1 failed"; exit 1; fi
	@status=0; $(foreach value,$(V),dv/run_tests.sh $(call sweep_obj,$(P),$(value)) $(BUILD)_$(P)_$(value) top || status=1;) \
	exit $$status

# the sweep ends apart from the default build, which the target all makes
sweep-builds:
	@pids=""; $(foreach end,$(SWEEP_BUILDS),$(call sweep_make,$(call end_param,$(end)),$(call end_value,$(end))) & pids="$$pids $$!";) \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; exit $$status

# every harness and testbench of test, sweep and coverage, so that one parallel make builds them all
builds: all harness-cases tb-builds sweep-builds coverage-builds

model:
	dv/model/run.sh $(BUILD)/model

clean:
	rm -rf obj obj_* build build_* $(SW_ELFS)

# synthesis and layout with OpenROAD-flow-scripts, outside CI; UNIT=<module> takes that unit
# alone from its partition top in syn/units, in a flow variant of its own
SYNTH_TOP = $(if $(UNIT),$(UNIT)_part,nfe_top)
SYNTH_SDC = $(if $(UNIT),syn/unit.sdc,syn/constraint.sdc)
SYNTH_VARIANT = $(if $(UNIT),$(UNIT)$(if $(VARIANT),_$(VARIANT)),$(or $(VARIANT),base))

ORFS_MAKE = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(BUILD)/orfs) \
  FLOW_VARIANT=$(SYNTH_VARIANT) $(if $(UNIT),NFE_UNIT=$(UNIT))

ORFS_REPORTS = $(BUILD)/orfs/reports/asap7/natchez_fe/$(SYNTH_VARIANT)
ORFS_RESULTS = $(BUILD)/orfs/results/asap7/natchez_fe/$(SYNTH_VARIANT)

# yosys-abc hangs with TERM unset or dumb and a long TMPDIR
synth:
	TERM=xterm TMPDIR=/tmp $(ORFS_MAKE) synth
	rm -f $(ORFS_REPORTS)/synth_wc_paths.txt
	NFE_LIBS="$$($(ORFS_MAKE) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" NFE_SDC=$(SYNTH_SDC) \
	  NFE_ROOT=$(CURDIR) NFE_TOP=$(SYNTH_TOP) NFE_NETLIST=$(ORFS_RESULTS)/1_2_yosys.v \
	  NFE_TIMING=$(ORFS_REPORTS)/synth_wc_paths.txt \
	  TMPDIR=/tmp sta -no_init -no_splash -exit syn/sta.tcl > $(ORFS_REPORTS)/synth_sta.log
	syn/report.py $(ORFS_REPORTS)/synth_stat.txt $(ORFS_REPORTS)/synth_wc_paths.txt $(SYNTH_TOP)

# layout, outside CI: the whole design is past what the flow routes here, so every unit is laid
# out alone from its partition top, with the same config and syn/unit.sdc, one unit after the
# other, and UNIT=<module> takes one. a unit past 40,000 cells takes the smallest sizes of its
# parameters that CI tests, given in PNR_PARAMS_<module>
PNR_UNITS := nfe_ctrl nfe_itlb nfe_align nfe_ftq nfe_decode nfe_uopq nfe_bpu nfe_icache nfe_uoc
PNR_PARAMS_nfe_ftq := FTQ_DEPTH 16 TAGE_TABLES 4
PNR_PARAMS_nfe_bpu := FTQ_DEPTH 16 TAGE_TABLES 4
PNR_PARAMS_nfe_uopq := FTQ_DEPTH 16 DEPTH 16
PNR_PARAMS_nfe_uoc := UOC_SETS 16

PNR_VARIANT = $(UNIT)_layout
PNR_MAKE = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(BUILD)/orfs) \
  FLOW_VARIANT=$(PNR_VARIANT) NFE_UNIT=$(UNIT) NFE_PARAMS="$(PNR_PARAMS_$(UNIT))"

pnr:
ifeq ($(UNIT),)
	@status=0; passed=0; failed=0; \
	for unit in $(PNR_UNITS); do \
	  if $(MAKE) --no-print-directory pnr UNIT=$$unit; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); status=1; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; exit $$status
else
	TERM=xterm TMPDIR=/tmp $(PNR_MAKE) || true
	mkdir -p $(BUILD)/orfs/reports/asap7/natchez_fe/$(PNR_VARIANT)
	NFE_UNIT=$(UNIT) NFE_RESULTS=$(BUILD)/orfs/results/asap7/natchez_fe/$(PNR_VARIANT) \
	  NFE_LOGS=$(BUILD)/orfs/logs/asap7/natchez_fe/$(PNR_VARIANT) \
	  NFE_LIBS_WC="$$($(PNR_MAKE) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  NFE_LIBS_BC="$$($(PNR_MAKE) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  openroad -no_init -no_splash -exit syn/pnr_check.tcl > $(BUILD)/orfs/reports/asap7/natchez_fe/$(PNR_VARIANT)/layout_check.txt 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL) |layout:|without rst_i' $(BUILD)/orfs/reports/asap7/natchez_fe/$(PNR_VARIANT)/layout_check.txt; exit $$status
endif
