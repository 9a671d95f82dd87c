[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DCEL_SMALL -DCEL_SRAM_BEHAVIOURAL -DCEL_PROPS_BLACKBOX --ignore-assertions \
  --empty-blackboxes --top cel_job_table cel_pkg.sv cel_macro_pkg.sv cel_sram_1r1w.sv \
  cel_hsiao_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_word.sv \
  cel_sram_secded_1r1w.sv cel_job_table.sv cel_job_table_props.sv cel_job_table_bind.sv
design -stash dut
read_slang -DCEL_SMALL -DFORMAL --top cel_job_table_props cel_pkg.sv cel_formal_start.sv cel_job_table_props.sv
design -copy-from dut cel_job_table
hierarchy -check -top cel_job_table
prep -top cel_job_table
select -assert-any cel_job_table/t:cel_job_table_props
select -assert-min 4 cel_job_table_props/t:$check

[files]
rtl/cel_pkg.sv
rtl/lib/cel_macro_pkg.sv
rtl/lib/cel_sram_1r1w.sv
rtl/lib/cel_hsiao_pkg.sv
rtl/lib/cel_secded_enc.sv
rtl/lib/cel_secded_dec.sv
rtl/lib/cel_secded_word.sv
rtl/lib/cel_sram_secded_1r1w.sv
rtl/job/cel_job_table.sv
dv/formal/cel_formal_start.sv
dv/formal/cel_job_table_props.sv
dv/formal/cel_job_table_bind.sv
