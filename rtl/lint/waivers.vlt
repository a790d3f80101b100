`verilator_config

// the package holds every shared constant, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/nfe_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/decode/nfe_isa_pkg.sv"

// package helpers take a whole fetch address or instruction word and use a few of its bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nfe_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/decode/nfe_isa_pkg.sv"

// build parameters default to the package constants of the same name
lint_off -rule VARHIDDEN -file "*rtl/top/nfe_top.sv" -match "*FTQ_DEPTH*"
lint_off -rule VARHIDDEN -file "*rtl/top/nfe_top.sv" -match "*UOC_SETS*"
lint_off -rule VARHIDDEN -file "*rtl/top/nfe_top.sv" -match "*TAGE_TABLES*"

// the training interface names its set after the package function that computes it
lint_off -rule VARHIDDEN -file "*rtl/if/nfe_train_if.sv" -match "*btb_set*"

// observation points read only by the prediction monitor and checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/nfe_bpu_ftq_if.sv" -match "*s1_override*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/nfe_ftq_ctrl_if.sv" -match "*empty*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bpu/nfe_bpu.sv" -match "*s0_succ_used*"

// history repair reads the repaired block's slots once the tagged tables exist
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/nfe_bpu_ftq_if.sv" -match "*repair_pred*"

// OKAY and EXOKAY, SLVERR and DECERR differ only in bit 0, and a fetch treats each pair alike
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/nfe_axi_rd_if.sv" -match "*rresp*"

// the lines of a delivered block are read by the I-cache testbench only, nfe_uoc takes them at lookup
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/nfe_fetch_block_if.sv" -match "*line_set*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/nfe_fetch_block_if.sv" -match "*line_way*"
