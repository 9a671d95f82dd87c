rtl/cel_pkg.sv
rtl/trk/cel_trk_pkg.sv
rtl/oc/cel_log_pkg.sv
rtl/lib/cel_macro_pkg.sv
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
rtl/lib/cel_fifo_ecc.sv
rtl/lib/cel_hsiao_pkg.sv
rtl/lib/cel_secded_enc.sv
rtl/lib/cel_secded_dec.sv
rtl/lib/cel_secded_word.sv
rtl/lib/cel_sram_secded_1rw.sv
rtl/lib/cel_sram_secded_1r1w.sv
rtl/lib/cel_sram_parity_1r1w.sv
rtl/lib/cel_crc32c.sv
rtl/lib/cel_lfsr.sv
rtl/lib/cel_scrambler.sv
rtl/lib/cel_circ_shift.sv
rtl/lib/cel_qc_accum.sv
rtl/lib/cel_code_colmem_ecc.sv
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
rtl/axi/cel_axi_split.sv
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
rtl/fb/cel_fb_addr.sv
rtl/fb/cel_fb_bank.sv
rtl/fb/cel_fb_rd_lane.sv
rtl/fb/cel_fb_rr_arb.sv
rtl/fb/cel_fb_slots.sv
rtl/fb/cel_fb_soft.sv
rtl/fb/cel_fb_wr_port.sv
rtl/fb/cel_frame_buf.sv
rtl/pc/cel_pc_popcount.sv
rtl/pc/cel_pc_weight.sv
rtl/pc/cel_precheck.sv
rtl/t1/cel_t1_back.sv
rtl/t1/cel_t1_check_read.sv
rtl/t1/cel_t1_check_row.sv
rtl/t1/cel_t1_checks.sv
rtl/t1/cel_t1_code_copy.sv
rtl/t1/cel_t1_count.sv
rtl/t1/cel_t1_edge_mem.sv
rtl/t1/cel_t1_engine.sv
rtl/t1/cel_t1_frame_ctrl.sv
rtl/t1/cel_t1_frame_mem.sv
rtl/t1/cel_t1_front.sv
rtl/t1/cel_t1_front_slot.sv
rtl/t1/cel_t1_lfsr_bank.sv
rtl/t1/cel_t1_popcount.sv
rtl/t1/cel_t1_prep.sv
rtl/t1/cel_t1_prior_rom.sv
rtl/t1/cel_t1_sched.sv
rtl/t1/cel_t1_seed_gen.sv
rtl/t1/cel_t1_thr_rom.sv
rtl/t1/cel_t1_unload.sv
rtl/t1/cel_t1_vn.sv
rtl/t1/cel_t1_vn_lanes.sv
rtl/t1/cel_t1_word_pipe.sv
rtl/t1/cel_t1_xfer_rom.sv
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
rtl/oc/cel_oc_pkg.sv
rtl/oc/cel_oc_frames.sv
rtl/oc/cel_oc_input.sv
rtl/oc/cel_oc_payload.sv
rtl/oc/cel_oc_syndrome.sv
rtl/oc/cel_oc_writer.sv
rtl/oc/cel_oc_dump.sv
rtl/oc/cel_out_check.sv
rtl/oc/cel_log_merge.sv
rtl/oc/cel_log_drain.sv
rtl/oc/cel_log_stats.sv
rtl/oc/cel_log_buffers.sv
rtl/oc/cel_err_log.sv
rtl/trk/cel_rl_tracker.sv
rtl/seq/cel_seq_pkg.sv
rtl/seq/cel_seq_slots.sv
rtl/seq/cel_seq_pending.sv
rtl/seq/cel_seq_events.sv
rtl/seq/cel_seq_chan_req.sv
rtl/seq/cel_seq_fields.sv
rtl/seq/cel_seq_result.sv
rtl/seq/cel_seq_step.sv
rtl/seq/cel_seq_recovery.sv
rtl/seq/cel_seq_t2_port.sv
rtl/seq/cel_seq_engine_port.sv
rtl/seq/cel_seq_check_mux.sv
rtl/seq/cel_recovery_seq.sv
rtl/chan/cel_chan_pkg.sv
rtl/chan/cel_chan_req.sv
rtl/chan/cel_chan_rd.sv
rtl/chan/cel_chan_wr.sv
rtl/chan/cel_chan_port.sv
rtl/cel_top.sv
