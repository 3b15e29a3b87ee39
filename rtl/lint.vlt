`verilator_config

// package constants also name register fields for the C header and the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// abort is a field name only, Verilator mangles it in the generated model
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/fw_pkg.sv" -match "*'abort'*"

