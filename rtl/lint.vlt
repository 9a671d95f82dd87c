`verilator_config
// build parameters of both builds live in one package, and each build uses only part of them
lint_off -rule UNUSEDPARAM -file "*/cel_pkg.sv"
