rtl/cel_pkg.sv
rtl/lib/cel_macro_pkg.sv
rtl/lib/cel_sram_1r1w.sv
rtl/lib/macro/fakeregfile_128x64.sv
rtl/lib/macro/fakeregfile_32x46.sv
rtl/lib/macro/fakeregfile_64x64.sv
rtl/lib/cel_fifo.sv
rtl/lib/cel_fifo_ecc.sv
rtl/lib/cel_hsiao_pkg.sv
rtl/lib/cel_secded_enc.sv
rtl/lib/cel_secded_dec.sv
rtl/lib/cel_secded_word.sv
rtl/lib/cel_sram_secded_1r1w.sv
rtl/lib/cel_circ_shift.sv
rtl/t2/cel_t2_pkg.sv
rtl/t2/cel_t2_ram_part.sv
rtl/t2/cel_t2_ecc_ram.sv
rtl/t2/cel_t2_edge_fifo.sv
rtl/t2/cel_t2_code_copy.sv
rtl/t2/cel_t2_frame.sv
rtl/t2/cel_t2_sched.sv
rtl/t2/cel_t2_pass1.sv
rtl/t2/cel_t2_pass2.sv
rtl/t2/cel_t2_bypass.sv
rtl/t2/cel_t2_engine.sv
