# read after dv/tb/tb.mk, whose TB_BUILD, TB_VERILATOR, TB_VFLAGS and tb_summary it uses
TB_PRIM_SEEDS ?= 1 2 3
TB_PRIM_CYCLES ?= 50000
TB_PRIM_BENCHES := fifo_depth4 fifo_depth5 fifo_depth1 skid arb_n5 arb_n8

tb_prim_top = $(if $(filter fifo%,$(1)),tb_nfe_fifo,$(if $(filter arb%,$(1)),tb_nfe_arb_rr,tb_nfe_skid))
tb_prim_param = $(if $(filter fifo%,$(1)),-GDEPTH=$(patsubst fifo_depth%,%,$(1)),$(if $(filter arb%,$(1)),-GN=$(patsubst arb_n%,%,$(1))))

.PHONY: tb-prim

tb-builds: $(foreach bench,$(TB_PRIM_BENCHES),$(TB_BUILD)/prim/$(bench)/tb_prim)

$(TB_BUILD)/prim/%/tb_prim: rtl/common.f rtl/common/nfe_fifo.sv rtl/common/nfe_skid.sv rtl/common/nfe_arb_rr.sv \
  dv/checkers/nfe_fifo_chk.sv dv/checkers/nfe_skid_chk.sv dv/checkers/nfe_arb_rr_chk.sv \
  dv/tb/prim/tb_nfe_fifo.sv dv/tb/prim/tb_nfe_skid.sv dv/tb/prim/tb_nfe_arb_rr.sv dv/tb/prim/prim.mk
	@mkdir -p $(@D)
	@$(TB_VERILATOR) --binary $(TB_VFLAGS) $(TB_QUICK_CXX) --top-module $(call tb_prim_top,$*) \
	  $(call tb_prim_param,$*) -Mdir $(@D) -o tb_prim \
	  rtl/common/nfe_fifo.sv rtl/common/nfe_skid.sv rtl/common/nfe_arb_rr.sv \
	  dv/checkers/nfe_fifo_chk.sv dv/checkers/nfe_skid_chk.sv dv/checkers/nfe_arb_rr_chk.sv \
	  dv/tb/prim/$(call tb_prim_top,$*).sv > $(@D)/build.log 2>&1 \
	  || { echo "tb-prim: FAIL, $* does not build (see $(@D)/build.log)"; exit 1; }

tb-prim: $(foreach bench,$(TB_PRIM_BENCHES),$(TB_BUILD)/prim/$(bench)/tb_prim)
	@rm -f $(TB_BUILD)/prim/run_*.log
	@for bench in $(TB_PRIM_BENCHES); do \
	  for seed in $(TB_PRIM_SEEDS); do \
	    $(TB_BUILD)/prim/$$bench/tb_prim +seed=$$seed +cycles=$(TB_PRIM_CYCLES) \
	      > $(TB_BUILD)/prim/run_$${bench}_seed$$seed.log 2>&1; \
	  done; \
	done
	@$(call tb_summary,$(TB_BUILD)/prim/run_*.log,tb-prim)
