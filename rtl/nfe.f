rtl/pkg/nfe_pkg.sv
rtl/if/nfe_csr_if.sv
rtl/if/nfe_redirect_if.sv
rtl/if/nfe_correction_if.sv
rtl/if/nfe_bpu_ftq_if.sv
rtl/if/nfe_ftq_fetch_if.sv
rtl/if/nfe_ftq_rd_if.sv
rtl/if/nfe_ftq_ctrl_if.sv
rtl/if/nfe_train_if.sv
rtl/if/nfe_itlb_if.sv
rtl/if/nfe_l2tlb_if.sv
rtl/if/nfe_axi_rd_if.sv
rtl/if/nfe_fetch_block_if.sv
rtl/if/nfe_inst_if.sv
rtl/if/nfe_uop_wr_if.sv
rtl/if/nfe_uopq_wr_if.sv
rtl/if/nfe_inval_if.sv
rtl/if/nfe_uoc_lookup_if.sv
rtl/if/nfe_uoc_align_if.sv
-f rtl/common.f
-f rtl/bpu.f
-f rtl/ftq.f
-f rtl/ctrl.f
-f rtl/fetch.f
-f rtl/decode.f
-f rtl/uoc.f
-f rtl/uopq.f
rtl/top/nfe_top.sv
