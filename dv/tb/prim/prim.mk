# read after dv/tb/tb.mk, whose TB_BUILD, TB_VERILATOR, TB_VFLAGS and tb_summary it uses
TB_PRIM_SEEDS ?= 1 2 3
TB_PRIM_CYCLES ?= 50000
TB_PRIM_RAMS := ram_d128_w56 ram_d128_w64 ram_d32_w8 ram_d256_w120
TB_PRIM_MACRO_RAMS := ram_asap7_d128_w56 ram_asap7_d1024_w2_macro ram_asap7_d64_w490 ram_asap7_d32_w490
TB_PRIM_BENCHES := fifo_depth4 fifo_depth5 fifo_depth1 arb_n5 arb_n8 \
  $(TB_PRIM_RAMS) $(addsuffix _macro,$(TB_PRIM_RAMS)) $(TB_PRIM_MACRO_RAMS)
TB_PRIM_MODELS := syn/models/fakeregfile_32x46.sv syn/models/fakeregfile_64x64.sv syn/models/fakeregfile_128x64.sv

tb_prim_top = $(if $(filter fifo%,$(1)),tb_nfe_fifo,$(if $(filter arb%,$(1)),tb_nfe_arb_rr,tb_nfe_ram_1r1w))
tb_prim_param = $(if $(filter fifo%,$(1)),-GDEPTH=$(patsubst fifo_depth%,%,$(1)),$(if $(filter arb%,$(1)),-GN=$(patsubst arb_n%,%,$(1)),$(if $(filter ram%,$(1)),$(call tb_prim_ram_param,$(1)))))

# ram benches are named ram[_asap7]_d<depth>_w<width>[_macro]
tb_prim_depth = $(patsubst d%,%,$(filter d%,$(subst _, ,$(1))))
tb_prim_width = $(patsubst w%,%,$(filter w%,$(subst _, ,$(1))))
tb_prim_ram_param = -GDEPTH=$(call tb_prim_depth,$(1)) -GWIDTH=$(call tb_prim_width,$(1)) \
  -GMACRO=$(if $(filter macro,$(subst _, ,$(1))),1,0)
tb_prim_macros = $(if $(filter ram_asap7%,$(1)),+define+NFE_ASAP7_MACROS $(TB_PRIM_MODELS))

.PHONY: tb-prim tb-build-prim

tb-builds: $(foreach bench,$(TB_PRIM_BENCHES),$(TB_BUILD)/prim/$(bench)/tb_prim)

$(TB_BUILD)/prim/%/tb_prim: rtl/common.f rtl/common/nfe_fifo.sv rtl/common/nfe_arb_rr.sv \
  rtl/common/nfe_ram_1r1w.sv $(TB_PRIM_MODELS) \
  dv/checkers/nfe_fifo_chk.sv dv/checkers/nfe_arb_rr_chk.sv \
  dv/tb/prim/tb_nfe_fifo.sv dv/tb/prim/tb_nfe_arb_rr.sv \
  dv/tb/prim/tb_nfe_ram_1r1w.sv dv/tb/prim/prim.mk
	@mkdir -p $(@D)
	@$(if $(filter ram_asap7%,$*),$(call tb_prim_macro_check,$*))
	@$(TB_VERILATOR) --binary $(TB_VFLAGS) $(TB_QUICK_CXX) --top-module $(call tb_prim_top,$*) \
	  $(call tb_prim_param,$*) $(call tb_prim_macros,$*) -Mdir $(@D) -o tb_prim \
	  rtl/common/nfe_fifo.sv rtl/common/nfe_arb_rr.sv rtl/common/nfe_ram_1r1w.sv \
	  dv/checkers/nfe_fifo_chk.sv dv/checkers/nfe_arb_rr_chk.sv \
	  dv/tb/prim/$(call tb_prim_top,$*).sv > $(@D)/build.log 2>&1 \
	  || { echo "tb-prim: FAIL, $* does not build (see $(@D)/build.log)"; exit 1; }

# the model cannot tell flops from macros, so the elaborated tree must hold the macros that
# the depth selects (32x46, 64x64, or 128x64 stacked), tiled over the width
define tb_prim_macro_check
$(TB_VERILATOR) --json-only $(TB_VFLAGS) --top-module tb_nfe_ram_1r1w $(call tb_prim_param,$(1)) \
	  $(call tb_prim_macros,$(1)) -Mdir $(@D)/tree rtl/common/nfe_ram_1r1w.sv dv/tb/prim/tb_nfe_ram_1r1w.sv \
	  > $(@D)/tree.log 2>&1 || { echo "tb-prim: FAIL, $(1) does not elaborate (see $(@D)/tree.log)"; exit 1; }; \
	depth=$(call tb_prim_depth,$(1)); width=$(call tb_prim_width,$(1)); \
	case $$depth in 32) rows=32; bits=46;; 64) rows=64; bits=64;; *) rows=128; bits=64;; esac; \
	expected=$$(( (depth + rows - 1) / rows * ((width + bits - 1) / bits) )); \
	found=$$(grep -o "\"modName\":\"fakeregfile_$${rows}x$${bits}\"" $(@D)/tree/*.tree.json | wc -l); \
	[ $$found -eq $$expected ] \
	  || { echo "tb-prim: FAIL, $(1) holds $$found fakeregfile_$${rows}x$${bits} macros, expected $$expected"; exit 1; }
endef

# the benches alone, so that a mutant run times its test apart from the build
tb-build-prim: $(foreach bench,$(TB_PRIM_BENCHES),$(TB_BUILD)/prim/$(bench)/tb_prim)

# contents start random, as in the harness
tb-prim: $(foreach bench,$(TB_PRIM_BENCHES),$(TB_BUILD)/prim/$(bench)/tb_prim)
	@rm -f $(TB_BUILD)/prim/run_*.log
	@for bench in $(TB_PRIM_BENCHES); do \
	  for seed in $(TB_PRIM_SEEDS); do \
	    case $$bench in ram*) random="+verilator+rand+reset+2 +verilator+seed+$$seed";; *) random="";; esac; \
	    $(TB_BUILD)/prim/$$bench/tb_prim +seed=$$seed +cycles=$(TB_PRIM_CYCLES) $$random \
	      > $(TB_BUILD)/prim/run_$${bench}_seed$$seed.log 2>&1; \
	  done; \
	done
	@$(call tb_summary,$(TB_BUILD)/prim/run_*.log,tb-prim)
