# gate-level checks of the synthesized netlist, outside CI: reset from X in Icarus, and one
# top-level run of the harness built from the netlist in a ports-only mode
GATES_NETLIST ?= $(BUILD)/orfs/results/asap7/natchez_fe/base/1_2_yosys.v
GATES_OBJ ?= obj_gates
GATES_BUILD ?= build_gates
GATES_CELLS ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_MODELS := $(wildcard syn/models/*.sv)
GATES_RESET_CYCLES ?= 1
GATES_RESET_RUN ?= 200
GATES_ELF ?= $(GATES_OBJ)/gates_loop.elf
GATES_RUN ?= --elf $(GATES_ELF) --seed 1 --ready 100
GATES_JOBS ?= 2
# address space of each compiler process, in GB, so that a netlist too large for the machine
# stops its build instead of the machine
GATES_MEM_GB ?= 10
# modules of at least this many statements are verilated on their own, which keeps the peak
# memory of Verilator to that of the largest module instead of the whole netlist
GATES_HIER_MIN ?= 20000

GATES_NETLIST_DIR := $(GATES_BUILD)/netlist
GATES_BLOCKS := $(GATES_OBJ)/blocks
# the platform's flop models are UDP tables, which Verilator does not take, so dv/gates has
# stand-ins for the flops and the unused UDPs of the other files are skipped by their guards
GATES_COMB_CELLS = $(filter-out %SEQ_RVT_TT_220101.v,$(wildcard $(GATES_CELLS)/*RVT*.v))
GATES_UDP_GUARDS = $(addprefix +define+,$(sort $(shell grep -ho '_udp_def_[a-z0-9_]*' $(GATES_COMB_CELLS) 2>/dev/null)))
GATES_SOURCES = $(GATES_COMB_CELLS) dv/gates/asap7_seq.sv $(GATES_MODELS)
GATES_VFLAGS = --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
  -Wno-TIMESCALEMOD $(GATES_UDP_GUARDS)
# the libraries hold nearly all of the design and compile at -O0, which takes about half the time
GATES_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
# C++ files per library, compiled GATES_JOBS at a time; with one group per job the largest
# library gave two translation units of 285 MB
GATES_GROUPS ?= 16

.PHONY: gates gates-reset gates-top gates-harness

# both parts run whatever the first gives, and each ends with a PASS or FAIL line
gates:
	@rm -f $(GATES_BUILD)/reset.result $(GATES_BUILD)/top.result
	@$(MAKE) --no-print-directory gates-reset; $(MAKE) --no-print-directory gates-top; \
	echo "gate-level check of $(GATES_NETLIST)"; \
	status=0; \
	for part in reset top; do \
	  if [ -s $(GATES_BUILD)/$$part.result ]; then cat $(GATES_BUILD)/$$part.result; \
	  else echo "gates $$part: FAIL, no result"; fi; \
	  grep -q ': PASS' $(GATES_BUILD)/$$part.result 2>/dev/null || status=1; \
	done; \
	exit $$status

gates-reset:
	@mkdir -p $(GATES_BUILD)
	@GATES_NETLIST=$(GATES_NETLIST) GATES_CELLS=$(GATES_CELLS) GATES_MODELS="$(GATES_MODELS)" GATES_MEM_GB=$(GATES_MEM_GB) \
	  GATES_DIR=$(GATES_BUILD)/reset GATES_RESULT=$(GATES_BUILD)/reset.result \
	  GATES_ARGS="+reset_cycles=$(GATES_RESET_CYCLES) +cycles=$(GATES_RESET_RUN)" dv/gates/reset.sh

# the harness build is a make of its own, so that a build failure still gives a FAIL line
gates-top:
	@mkdir -p $(GATES_BUILD)
	@echo "gates top: FAIL, the harness or the program was not built (see $(GATES_BUILD)/top_build.log)" \
	  > $(GATES_BUILD)/top.result
	@if [ ! -f $(GATES_NETLIST) ]; then \
	  echo "gates top: FAIL, no netlist at $(GATES_NETLIST)" | tee $(GATES_BUILD)/top.result; exit 1; fi
	@$(MAKE) --no-print-directory gates-harness $(GATES_ELF) $(SPIKE) \
	  > $(GATES_BUILD)/top_build.log 2>&1 || { cat $(GATES_BUILD)/top.result; exit 1; }
	@GATES_HARNESS=$(GATES_OBJ)/nfe_harness GATES_RESULT=$(GATES_BUILD)/top.result \
	  GATES_LOG=$(GATES_BUILD)/top_run.log dv/gates/top.sh $(GATES_RUN)

gates-harness: $(GATES_OBJ)/nfe_harness

# one file per module, so that each library reads only the modules below it
$(GATES_NETLIST_DIR)/modules.txt: $(GATES_NETLIST) dv/gates/split_netlist.py
	rm -rf $(GATES_NETLIST_DIR)
	/usr/bin/time -v -o $(GATES_BUILD)/split.time dv/gates/split_netlist.py $< nfe_top $(GATES_NETLIST_DIR) $(GATES_HIER_MIN)

# the libraries one at a time, each compiled with GATES_JOBS jobs, then the harness around the top
$(GATES_OBJ)/nfe_harness: $(GATES_NETLIST_DIR)/modules.txt $(GATES_SOURCES) $(HARNESS_CPP) $(HARNESS_HDR) \
  dv/gates/block.sh dv/gates/gates.mk
	rm -rf $(GATES_BLOCKS)
	GATES_BLOCKS=$(GATES_BLOCKS) GATES_NETLIST_DIR=$(GATES_NETLIST_DIR) GATES_MEM_GB=$(GATES_MEM_GB) \
	  GATES_JOBS=$(GATES_JOBS) GATES_GROUPS=$(GATES_GROUPS) GATES_VFLAGS="$(GATES_VFLAGS)" GATES_OPT="$(GATES_OPT)" \
	  GATES_SOURCES="$(GATES_SOURCES)" \
	  $(MAKE) --no-print-directory -j1 -f $(GATES_NETLIST_DIR)/blocks.mk GATES_BLOCKS=$(GATES_BLOCKS) \
	  $$(sed -n 's/^GATES_BLOCK_NAMES := //p' $(GATES_NETLIST_DIR)/blocks.mk | tr ' ' '\n' | sed 's|^\(.\)|$(GATES_BLOCKS)/\1|; s|$$|/done|')
	@mkdir -p $(GATES_OBJ)/harness_build
	ulimit -v $$(($(GATES_MEM_GB) * 1048576)) && \
	/usr/bin/time -v -o $(GATES_OBJ)/harness_build.time nice $(VERILATOR) --cc --exe --build \
	  $(call verilator_jobs,$(GATES_JOBS)) --top-module nfe_top $(GATES_VFLAGS) \
	  -CFLAGS "-std=c++17 -DNFE_PORTS_ONLY -I$(abspath $(HARNESS_DIR))" -MAKEFLAGS "$(HARNESS_OPT)" \
	  -Mdir $(GATES_OBJ)/harness_build -o $(abspath $@) -y $(GATES_BLOCKS)/wrappers -y $(GATES_NETLIST_DIR) \
	  $(GATES_NETLIST_DIR)/nfe_top.v $(GATES_SOURCES) $(abspath $(HARNESS_CPP)) \
	  $$(ls $(abspath $(GATES_BLOCKS))/*/lib*.a)

$(GATES_OBJ)/gates_loop.elf: dv/gates/gates_loop.S sw/kernel.inc sw/link.ld
	@mkdir -p $(@D)
	$(RISCV_GCC) $(SW_CFLAGS) -Isw $< -o $@
