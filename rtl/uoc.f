rtl/uoc/nfe_uoc_pkg.sv
rtl/uoc/nfe_uoc_tags.sv
rtl/uoc/nfe_uoc_cover.sv
rtl/uoc/nfe_uoc_decide.sv
rtl/uoc/nfe_uoc_stream.sv
rtl/uoc/nfe_uoc_build.sv
rtl/uoc/nfe_uoc.sv
