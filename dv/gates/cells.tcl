# the standard cells become their Liberty functions and are flattened into the modules of the
# design, which keep their hierarchy; the macros stay instances of the models in syn/models
yosys -import

read_verilog $::env(NFE_NETLIST)
setattr -mod -set keep_hierarchy 1 *
foreach lib $::env(NFE_LIBS) {
  read_liberty -ignore_miss_func $lib
}
foreach model $::env(NFE_MODELS) {
  read_verilog -sv -lib $model
}
hierarchy -check -top $::env(NFE_TOP)
flatten
opt_clean -purge
yosys rename -hide w:*
opt_clean -purge
stat -top $::env(NFE_TOP)
write_verilog -noattr $::env(NFE_OUT)
