[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DCEL_SMALL -DCEL_PROPS_BLACKBOX --ignore-assertions --empty-blackboxes \
  --top cel_chan_req cel_pkg.sv cel_chan_pkg.sv cel_chan_req.sv cel_chan_req_props.sv \
  cel_chan_req_bind.sv
design -stash dut
read_slang -DCEL_SMALL -DFORMAL --top cel_chan_req_props cel_pkg.sv cel_chan_pkg.sv \
  cel_formal_start.sv cel_chan_req_props.sv
design -copy-from dut cel_chan_req
hierarchy -check -top cel_chan_req
prep -top cel_chan_req
select -assert-any cel_chan_req/t:cel_chan_req_props
select -assert-min 4 cel_chan_req_props/t:$check

[files]
rtl/cel_pkg.sv
rtl/chan/cel_chan_pkg.sv
rtl/chan/cel_chan_req.sv
dv/formal/cel_formal_start.sv
dv/formal/cel_chan_req_props.sv
dv/formal/cel_chan_req_bind.sv
