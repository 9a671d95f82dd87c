`verilator_config
// build parameters of both builds live in one package, and each build uses only part of them
lint_off -rule UNUSEDPARAM -file "*/cel_pkg.sv"
// the ECC flags of a FIFO held in flops are constant, so its owners may leave them open
lint_off -rule PINMISSING -file "*" -match "*missing pin: 'o_corrected'*"
lint_off -rule PINMISSING -file "*" -match "*missing pin: 'o_uncorrectable'*"
