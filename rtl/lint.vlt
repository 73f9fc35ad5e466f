`verilator_config
// the package carries every code and field of the specification, and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*/sbr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/sbr_lbist_pkg.sv"
