# Hierarchical synthesis sizes every module before it decides which ones to keep, and it stops on a
# black box without a cost. A black box is only instanced by its parent here, so any cost will do.
# The = prefix is needed because a plain selection leaves out black boxes.
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    setattr -mod -set gate_cost_equivalent 1 =$module
  }
}
