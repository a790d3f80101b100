BUILD ?= build
TB_BUILD := $(BUILD)/tb
TB_VERILATOR ?= verilator
TB_JOBS ?= $(shell nproc)
TB_BASE_VFLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style
TB_VFLAGS = $(TB_BASE_VFLAGS) $(call verilator_jobs,$(TB_JOBS))
TB_BASE = $(shell grep -E '^rtl/(pkg|if)/' rtl/nfe.f)
TB_LIST = $(shell cat $(1) 2>/dev/null)

# the benches run for seconds, so their C++ is compiled without optimization to save build time
TB_QUICK_CXX := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TB_FTQ_DEPTHS ?= 48 16 64
TB_FTQ_SEEDS ?= 1 2
TB_FTQ_CYCLES ?= 200000
TB_ICACHE_SEEDS ?= 1 2 3
TB_ICACHE_CYCLES ?= 100000
TB_DECODE_SEEDS ?= 1 2
TB_UOC_SETS ?= 64 16
TB_UOC_SEEDS ?= 1 2 3 4
TB_UOC_CYCLES ?= 20000
TB_UOC_CASES ?= uoc_incl_cross_line_evict uoc_incl_cross_line_build_drop uoc_build_tail_way_in_decode \
  uoc_build_report_in_read_cycle uoc_incl_build_parity_drop uoc_build_report_while_tail_waits \
  uoc_incl_fence_i_during_build uoc_incl_sfence_during_build uoc_fence_drops_build_buffer \
  uoc_incl_sfence_page_other_line uoc_incl_page_cross_window uoc_fused_pair_block_end \
  uoc_build_report_meets_write uoc_replace_round_robin uoc_meta_write_meets_lookup \
  uoc_append_fills_last_line uoc_append_report_meets_read uoc_append_report_meets_fill \
  uoc_append_fence_meets_fill uoc_append_fill_then_new_lines uoc_append_fill_keeps_own_lines
TB_UOC_REPLACE_SETS ?= 64
TB_UOC_REPLACE_CASES ?= uoc_replace_round_robin uoc_replace_aging uoc_replace_age_on_decline_only

TB_FTQ_SRC = $(TB_BASE) $(call TB_LIST,rtl/common.f) $(call TB_LIST,rtl/ftq.f) rtl/ftq.f \
  dv/checkers/nfe_ftq_chk.sv dv/tb/ftq/tb_ftq.sv dv/tb/tb.mk
TB_ICACHE_SRC = $(TB_BASE) $(call TB_LIST,rtl/common.f) $(call TB_LIST,rtl/fetch.f) rtl/fetch.f \
  dv/checkers/nfe_icache_chk.sv dv/tb/icache/tb_icache.sv dv/tb/tb.mk
TB_DECODE_SRC = $(TB_BASE) $(call TB_LIST,rtl/common.f) $(call TB_LIST,rtl/decode.f) rtl/decode.f \
  dv/checkers/nfe_decode_chk.sv dv/tb/decode/tb_decode_top.sv dv/tb/decode/tb_decode.cpp \
  dv/harness/ref_decoder.h dv/harness/ref_decoder.cpp dv/tb/tb.mk

# one line per target from the run logs
define tb_summary
	pass=0; fail=0; first=""; \
	for log in $(1); do \
	  if grep -q '^PASS ' $$log; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); \
	    [ -n "$$first" ] || first=$$(grep -m1 -E '^FAIL ' $$log || echo "no result in $$log"); fi; \
	done; \
	if [ $$fail -eq 0 ] && [ $$pass -gt 0 ]; then echo "$(2): PASS $$pass runs"; \
	else echo "$(2): FAIL $$fail of $$((pass + fail)) runs, first: $$first"; exit 1; fi
endef

.PHONY: tb tb-ftq tb-icache tb-decode tb-uoc

tb: tb-ftq tb-icache tb-decode tb-uoc

$(TB_BUILD)/ftq/depth%/tb_ftq: $(TB_FTQ_SRC)
	@mkdir -p $(@D)
	@$(TB_VERILATOR) --binary $(TB_VFLAGS) $(TB_QUICK_CXX) --top-module tb_ftq -GDEPTH=$* -Mdir $(@D) -o tb_ftq \
	  $(TB_BASE) -f rtl/common.f -f rtl/ftq.f dv/checkers/nfe_ftq_chk.sv dv/tb/ftq/tb_ftq.sv \
	  > $(@D)/build.log 2>&1 \
	  || { echo "tb-ftq: FAIL, depth $* does not build (see $(@D)/build.log)"; exit 1; }

$(TB_BUILD)/icache/obj/tb_icache: $(TB_ICACHE_SRC)
	@mkdir -p $(@D)
	@$(TB_VERILATOR) --binary $(TB_VFLAGS) $(TB_QUICK_CXX) --top-module tb_icache -Mdir $(@D) -o tb_icache \
	  $(TB_BASE) -f rtl/common.f -f rtl/fetch.f dv/checkers/nfe_icache_chk.sv dv/tb/icache/tb_icache.sv \
	  > $(@D)/build.log 2>&1 \
	  || { echo "tb-icache: FAIL, does not build (see $(@D)/build.log)"; exit 1; }

# the reference decoder is the harness's own, compiled into the test
$(TB_BUILD)/decode/obj/tb_decode: $(TB_DECODE_SRC)
	@mkdir -p $(@D)
	@$(TB_VERILATOR) --cc --exe --build $(TB_VFLAGS) --top-module tb_decode_top -Mdir $(@D) -o tb_decode \
	  -CFLAGS "-O2 -I$(abspath dv/harness)" $(TB_BASE) -f rtl/common.f -f rtl/decode.f \
	  dv/checkers/nfe_decode_chk.sv dv/tb/decode/tb_decode_top.sv \
	  $(abspath dv/tb/decode/tb_decode.cpp) $(abspath dv/harness/ref_decoder.cpp) \
	  > $(@D)/build.log 2>&1 \
	  || { echo "tb-decode: FAIL, does not build (see $(@D)/build.log)"; exit 1; }

tb-ftq: $(foreach depth,$(TB_FTQ_DEPTHS),$(TB_BUILD)/ftq/depth$(depth)/tb_ftq)
	@rm -f $(TB_BUILD)/ftq/run_*.log
	@for depth in $(TB_FTQ_DEPTHS); do \
	  for seed in $(TB_FTQ_SEEDS); do \
	    $(TB_BUILD)/ftq/depth$$depth/tb_ftq +seed=$$seed +cycles=$(TB_FTQ_CYCLES) \
	      > $(TB_BUILD)/ftq/run_depth$${depth}_seed$$seed.log 2>&1; \
	  done; \
	done
	@$(call tb_summary,$(TB_BUILD)/ftq/run_*.log,tb-ftq)

tb-icache: $(TB_BUILD)/icache/obj/tb_icache
	@rm -f $(TB_BUILD)/icache/run_*.log
	@for seed in $(TB_ICACHE_SEEDS); do \
	  $< +seed=$$seed +cycles=$(TB_ICACHE_CYCLES) > $(TB_BUILD)/icache/run_seed$$seed.log 2>&1; \
	done
	@$(call tb_summary,$(TB_BUILD)/icache/run_*.log,tb-icache)

tb-decode: $(TB_BUILD)/decode/obj/tb_decode
	@rm -f $(TB_BUILD)/decode/run_*.log
	@for seed in $(TB_DECODE_SEEDS); do \
	  $< +seed=$$seed > $(TB_BUILD)/decode/run_seed$$seed.log 2>&1; \
	done
	@$(call tb_summary,$(TB_BUILD)/decode/run_*.log,tb-decode)

# directed benches of the prediction pipeline and the target adder
.PHONY: tb-bpu tb-sklansky

$(TB_BUILD)/bpu/Vnfe_bpu_tb: dv/tb/bpu/nfe_bpu_tb.f dv/tb/bpu/nfe_bpu_tb.sv $(call TB_LIST,rtl/bpu.f) rtl/pkg/nfe_pkg.sv \
  rtl/common/nfe_ram_1rw.sv rtl/common/nfe_ram_1r1w.sv
	@mkdir -p $(@D)
	@$(TB_VERILATOR) --binary $(TB_VFLAGS) $(TB_QUICK_CXX) --top-module nfe_bpu_tb -Mdir $(@D) \
	  -f dv/tb/bpu/nfe_bpu_tb.f > $(@D)/build.log 2>&1 \
	  || { echo "tb-bpu: FAIL, does not build (see $(@D)/build.log)"; exit 1; }

tb-bpu: $(TB_BUILD)/bpu/Vnfe_bpu_tb
	@$(TB_BUILD)/bpu/Vnfe_bpu_tb > $(TB_BUILD)/bpu/run.log 2>&1; \
	if grep -q 'nfe_bpu_tb passed' $(TB_BUILD)/bpu/run.log; then echo "tb-bpu: PASS"; \
	else echo "tb-bpu: FAIL, first: $$(grep -m1 '^FAIL' $(TB_BUILD)/bpu/run.log)"; exit 1; fi

$(TB_BUILD)/sklansky/Vtb_nfe_sklansky_add: rtl/common/nfe_sklansky_add.sv dv/tb/sklansky/tb_nfe_sklansky_add.sv
	@mkdir -p $(@D)
	@$(TB_VERILATOR) --binary $(TB_VFLAGS) $(TB_QUICK_CXX) --top-module tb_nfe_sklansky_add -Mdir $(@D) \
	  rtl/common/nfe_sklansky_add.sv dv/tb/sklansky/tb_nfe_sklansky_add.sv > $(@D)/build.log 2>&1 \
	  || { echo "tb-sklansky: FAIL, does not build (see $(@D)/build.log)"; exit 1; }

tb-sklansky: $(TB_BUILD)/sklansky/Vtb_nfe_sklansky_add
	@$(TB_BUILD)/sklansky/Vtb_nfe_sklansky_add > $(TB_BUILD)/sklansky/run.log 2>&1 \
	  && echo "tb-sklansky: PASS" || { echo "tb-sklansky: FAIL (see $(TB_BUILD)/sklansky/run.log)"; exit 1; }

# directed benches of single units, against the whole RTL file list
TB_DIRECTED := tb_itlb_miss_event tb_itlb_pmp tb_itlb_asid tb_ubtb_victim
.PHONY: tb-directed

$(TB_BUILD)/directed/%.built: dv/tb/directed/%.sv $(shell grep -hv '^-f' rtl/*.f)
	@mkdir -p $(TB_BUILD)/directed/$*
	@$(TB_VERILATOR) --binary $(TB_VFLAGS) $(TB_QUICK_CXX) --top-module $* -Mdir $(TB_BUILD)/directed/$* \
	  -f rtl/nfe.f dv/tb/directed/$*.sv > $(TB_BUILD)/directed/$*/build.log 2>&1 \
	  || { echo "tb-directed: FAIL, $* does not build (see $(TB_BUILD)/directed/$*/build.log)"; exit 1; }
	@touch $@

tb-directed: $(foreach bench,$(TB_DIRECTED),$(TB_BUILD)/directed/$(bench).built)
	@status=0; for bench in $(TB_DIRECTED); do \
	  $(TB_BUILD)/directed/$$bench/V$$bench > $(TB_BUILD)/directed/$$bench/run.log 2>&1; \
	  grep -q "^PASS $$bench" $(TB_BUILD)/directed/$$bench/run.log || { status=1; echo "tb-directed: FAIL $$bench"; }; \
	done; [ $$status -eq 0 ] && echo "tb-directed: PASS"

# successor table against a reference of its writes
TB_SUCC_SEEDS ?= 1 2 3
TB_SUCC_CYCLES ?= 20000

$(TB_BUILD)/succ/obj/tb_succ: dv/tb/succ/tb_succ.sv dv/checkers/nfe_succ_chk.sv rtl/bpu/nfe_succ.sv \
  rtl/common/nfe_ram_1rw.sv rtl/pkg/nfe_pkg.sv dv/tb/tb.mk
	@mkdir -p $(@D)
	@$(TB_VERILATOR) --binary $(TB_VFLAGS) $(TB_QUICK_CXX) --top-module tb_succ -Mdir $(@D) -o tb_succ \
	  rtl/pkg/nfe_pkg.sv rtl/common/nfe_ram_1rw.sv rtl/bpu/nfe_succ.sv dv/checkers/nfe_succ_chk.sv \
	  dv/tb/succ/tb_succ.sv > $(@D)/build.log 2>&1 \
	  || { echo "tb-succ: FAIL, does not build (see $(@D)/build.log)"; exit 1; }

.PHONY: tb-succ
tb-succ: $(TB_BUILD)/succ/obj/tb_succ
	@rm -f $(TB_BUILD)/succ/run_*.log
	@for seed in $(TB_SUCC_SEEDS); do \
	  $< +seed=$$seed +cycles=$(TB_SUCC_CYCLES) > $(TB_BUILD)/succ/run_seed$$seed.log 2>&1; \
	done
	@$(call tb_summary,$(TB_BUILD)/succ/run_*.log,tb-succ)

# micro-op cache: random traffic with invalidations, fences, resets and parity flips, a warm
# random program, a loop of taken blocks whose hit rate must reach 70 percent, the
# counterexamples of the inclusion models as directed cases, and the replacement order cases
TB_UOC_SRC = $(TB_BASE) $(call TB_LIST,rtl/common.f) $(call TB_LIST,rtl/uoc.f) rtl/uoc.f \
  dv/checkers/nfe_uoc_chk.sv dv/tb/uoc/tb_uoc.sv dv/tb/tb.mk

$(TB_BUILD)/uoc/sets%/tb_uoc: $(TB_UOC_SRC)
	@mkdir -p $(@D)
	@$(TB_VERILATOR) --binary $(TB_VFLAGS) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  --top-module tb_uoc -GUOC_SETS=$* -Mdir $(@D) -o tb_uoc \
	  $(TB_BASE) -f rtl/common.f -f rtl/uoc.f dv/checkers/nfe_uoc_chk.sv dv/tb/uoc/tb_uoc.sv \
	  > $(@D)/build.log 2>&1 \
	  || { echo "tb-uoc: FAIL, $* sets do not build (see $(@D)/build.log)"; exit 1; }

tb-uoc: $(foreach sets,$(TB_UOC_SETS),$(TB_BUILD)/uoc/sets$(sets)/tb_uoc)
	@rm -f $(TB_BUILD)/uoc/run_*.log
	@for sets in $(TB_UOC_SETS); do \
	  for seed in $(TB_UOC_SEEDS); do \
	    for mode in random warm; do \
	      $(TB_BUILD)/uoc/sets$$sets/tb_uoc +seed=$$seed +cycles=$(TB_UOC_CYCLES) +mode=$$mode \
	        > $(TB_BUILD)/uoc/run_sets$${sets}_$${mode}_seed$$seed.log 2>&1; \
	    done; \
	    $(TB_BUILD)/uoc/sets$$sets/tb_uoc +seed=$$seed +cycles=$(TB_UOC_CYCLES) +mode=loop +min_hit=70 \
	      > $(TB_BUILD)/uoc/run_sets$${sets}_loop_seed$$seed.log 2>&1; \
	  done; \
	  for case in $(TB_UOC_CASES); do \
	    $(TB_BUILD)/uoc/sets$$sets/tb_uoc +seed=1 +mode=$$case > $(TB_BUILD)/uoc/run_sets$${sets}_$$case.log 2>&1; \
	  done; \
	done
	@$(call tb_summary,$(TB_BUILD)/uoc/run_*.log,tb-uoc)

# the replacement order cases alone, at one size unless told otherwise, for the mutant runner
.PHONY: tb-uoc-replace

tb-uoc-replace: $(foreach sets,$(TB_UOC_REPLACE_SETS),$(TB_BUILD)/uoc/sets$(sets)/tb_uoc)
	@rm -f $(TB_BUILD)/uoc/replace_*.log
	@for sets in $(TB_UOC_REPLACE_SETS); do \
	  for case in $(TB_UOC_REPLACE_CASES); do \
	    $(TB_BUILD)/uoc/sets$$sets/tb_uoc +seed=1 +mode=$$case > $(TB_BUILD)/uoc/replace_sets$${sets}_$$case.log 2>&1; \
	  done; \
	done
	@$(call tb_summary,$(TB_BUILD)/uoc/replace_*.log,tb-uoc-replace)

# the benches alone, so that a mutant run times its test apart from the build
.PHONY: tb-build-icache tb-build-decode tb-build-succ tb-build-uoc tb-build-uoc-replace

tb-build-icache: $(TB_BUILD)/icache/obj/tb_icache
tb-build-decode: $(TB_BUILD)/decode/obj/tb_decode
tb-build-succ: $(TB_BUILD)/succ/obj/tb_succ
tb-build-uoc: $(foreach sets,$(TB_UOC_SETS),$(TB_BUILD)/uoc/sets$(sets)/tb_uoc)
tb-build-uoc-replace: $(foreach sets,$(TB_UOC_REPLACE_SETS),$(TB_BUILD)/uoc/sets$(sets)/tb_uoc)

# every bench binary, for one parallel make ahead of the runs
.PHONY: tb-builds

tb-builds: $(foreach depth,$(TB_FTQ_DEPTHS),$(TB_BUILD)/ftq/depth$(depth)/tb_ftq) $(TB_BUILD)/icache/obj/tb_icache \
  $(TB_BUILD)/decode/obj/tb_decode $(foreach sets,$(TB_UOC_SETS),$(TB_BUILD)/uoc/sets$(sets)/tb_uoc) \
  $(TB_BUILD)/bpu/Vnfe_bpu_tb $(TB_BUILD)/sklansky/Vtb_nfe_sklansky_add \
  $(foreach bench,$(TB_DIRECTED),$(TB_BUILD)/directed/$(bench).built) $(TB_BUILD)/succ/obj/tb_succ
