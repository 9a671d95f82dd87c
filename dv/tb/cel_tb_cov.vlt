`verilator_config

// line and branch points are counted in the design only; the covergroups of the bench stay
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"

// Line coverage keeps every block apart, so bit-sliced logic (the barrel shifter, the CRC, the
// channel read FIFO) then looks like a loop between slices. The evaluation order is unchanged.
lint_off -rule UNOPTFLAT
