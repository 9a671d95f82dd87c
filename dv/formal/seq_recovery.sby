[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DCEL_SMALL -DCEL_PROPS_BLACKBOX --ignore-assertions --empty-blackboxes \
  --top cel_seq_recovery cel_pkg.sv cel_t2_pkg.sv cel_oc_pkg.sv cel_macro_pkg.sv cel_sram_1r1w.sv \
  cel_hsiao_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_word.sv cel_fifo.sv \
  cel_fifo_ecc.sv cel_trk_pkg.sv cel_log_pkg.sv cel_seq_pkg.sv cel_seq_recovery.sv \
  cel_seq_recovery_props.sv cel_seq_recovery_bind.sv
design -stash dut
read_slang -DCEL_SMALL -DFORMAL --top cel_seq_recovery_props cel_pkg.sv cel_t2_pkg.sv \
  cel_oc_pkg.sv cel_trk_pkg.sv cel_log_pkg.sv cel_seq_pkg.sv cel_formal_start.sv cel_seq_recovery_props.sv
design -copy-from dut cel_seq_recovery
hierarchy -check -top cel_seq_recovery
prep -top cel_seq_recovery
select -assert-any cel_seq_recovery/t:cel_seq_recovery_props
select -assert-min 4 cel_seq_recovery_props/t:$check

[files]
rtl/cel_pkg.sv
rtl/t2/cel_t2_pkg.sv
rtl/oc/cel_oc_pkg.sv
rtl/lib/cel_macro_pkg.sv
rtl/lib/cel_sram_1r1w.sv
rtl/lib/cel_hsiao_pkg.sv
rtl/lib/cel_secded_enc.sv
rtl/lib/cel_secded_dec.sv
rtl/lib/cel_secded_word.sv
rtl/lib/cel_fifo.sv
rtl/lib/cel_fifo_ecc.sv
rtl/trk/cel_trk_pkg.sv
rtl/oc/cel_log_pkg.sv
rtl/seq/cel_seq_pkg.sv
rtl/seq/cel_seq_recovery.sv
dv/formal/cel_formal_start.sv
dv/formal/cel_seq_recovery_props.sv
dv/formal/cel_seq_recovery_bind.sv
