[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DCEL_SMALL -DCEL_PROPS_BLACKBOX --ignore-assertions --empty-blackboxes \
  --top cel_fb_slots cel_pkg.sv cel_fb_rr_arb.sv cel_fb_slots.sv cel_fb_slots_props.sv \
  cel_fb_slots_bind.sv
design -stash dut
read_slang -DCEL_SMALL -DFORMAL --top cel_fb_slots_props cel_pkg.sv cel_formal_start.sv cel_fb_slots_props.sv
design -copy-from dut cel_fb_slots
hierarchy -check -top cel_fb_slots
prep -top cel_fb_slots
select -assert-any cel_fb_slots/t:cel_fb_slots_props
select -assert-min 4 cel_fb_slots_props/t:$check

[files]
rtl/cel_pkg.sv
rtl/fb/cel_fb_rr_arb.sv
rtl/fb/cel_fb_slots.sv
dv/formal/cel_formal_start.sv
dv/formal/cel_fb_slots_props.sv
dv/formal/cel_fb_slots_bind.sv
