rtl/cel_pkg.sv
rtl/lib/cel_sram_1rw.sv
rtl/lib/cel_sram_1r1w.sv
rtl/lib/macro/fakeram7_128x64.sv
rtl/lib/macro/fakeram7_2048x39.sv
rtl/lib/macro/fakeram7_256x256.sv
rtl/lib/macro/fakeram7_256x32.sv
rtl/lib/macro/fakeram7_256x34.sv
rtl/lib/macro/fakeram7_64x21.sv
rtl/lib/macro/fakeram7_64x25.sv
rtl/lib/macro/fakeram7_64x28.sv
rtl/lib/macro/fakeregfile_128x64.sv
rtl/lib/macro/fakeregfile_32x46.sv
rtl/lib/macro/fakeregfile_64x64.sv
rtl/lib/cel_fifo.sv
rtl/lib/cel_secded_enc.sv
rtl/lib/cel_secded_dec.sv
rtl/lib/cel_crc32c.sv
rtl/lib/cel_lfsr.sv
rtl/lib/cel_scrambler.sv
rtl/lib/cel_circ_shift.sv
rtl/lib/cel_qc_accum.sv
rtl/lib/cel_code_colmem.sv
rtl/regs/cel_code_check.sv
rtl/regs/cel_code_table.sv
rtl/regs/cel_regs.sv
rtl/job/cel_job_check.sv
rtl/job/cel_job_cpl.sv
rtl/job/cel_job_dispatch.sv
rtl/job/cel_job_fetch.sv
rtl/job/cel_job_mgr.sv
rtl/job/cel_job_table.sv
rtl/axi/cel_axi_mgr.sv
rtl/axi/cel_axi_rd.sv
rtl/axi/cel_axi_wr.sv
rtl/enc/cel_enc_pkg.sv
rtl/enc/cel_enc_assemble.sv
rtl/enc/cel_enc_codes.sv
rtl/enc/cel_enc_ctx.sv
rtl/enc/cel_enc_fetch.sv
rtl/enc/cel_enc_outbuf.sv
rtl/enc/cel_enc_parity.sv
rtl/enc/cel_enc_scramble.sv
rtl/enc/cel_encoder.sv
rtl/chan/cel_chan_port.sv
rtl/cel_top.sv
