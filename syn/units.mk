# units of each engine, every one a synthesis run of its own
T1_UNITS := cel_t1_code_copy cel_t1_frame_ctrl cel_t1_prep cel_t1_sched cel_t1_word_pipe \
  cel_t1_lfsr_bank cel_t1_checks cel_t1_front cel_t1_edge_mem cel_t1_vn cel_t1_back \
  cel_t1_frame_mem cel_t1_count cel_t1_unload

# A black box takes the port widths of its default parameters, so the tier-2 units instanced with
# other values (cel_t2_bypass, the cel_t2_ecc_ram memories) are synthesized inside the engine run.
T2_UNITS := cel_t2_code_copy cel_t2_frame cel_t2_sched cel_t2_pass1 cel_t2_pass2 cel_t2_edge_fifo

# modules below the top's units that the timing summary names: the slot share, the pass-counted GC
# guard and the SECDED memories of the code copies, the code table and the sequencer tables
TOP_DETAIL_UNITS := u_frame_buf/u_slots u_recovery_seq/u_events u_encoder/u_colmem \
  u_precheck/u_code u_out_check/u_syndrome/u_colmem u_code_table/u_master \
  u_recovery_seq/u_ctx_ram u_recovery_seq/u_state_ram u_recovery_seq/u_hold_ram
