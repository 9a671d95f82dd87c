# The clock pin sits at the middle of the bottom edge. Placed by the pin placer, it landed near a
# corner of the macro-heavy units, and the unbuffered wire from it to the root buffer alone took
# about 100 ps at the fast corner.
set die [[ord::get_db_block] getDieArea]
set middle [ord::dbu_to_microns [expr {([$die xMin] + [$die xMax]) / 2}]]
place_pin -pin_name i_clk -layer $::env(IO_PLACER_V) -location [list $middle 0] \
  -pin_size {0.024 0.144} -force_to_die_boundary
