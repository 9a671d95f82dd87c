`verilator_config

// one model of the tier-1 engine serves every instance
hier_block -module "cel_t1_engine"

// The block is seen through its library wrapper, whose outputs all depend on its inputs, so the
// result handshake looks like a loop. Elab shows that no engine input reaches an output without
// a flip-flop.
lint_off -rule UNOPTFLAT -file "*rtl/cel_top.sv"
lint_off -rule UNOPTFLAT -file "*dv/unit/t1/tb_t1_engine.sv"
