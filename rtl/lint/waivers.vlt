`verilator_config

// the package holds every shared constant, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/nfe_pkg.sv"
