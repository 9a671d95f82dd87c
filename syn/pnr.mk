# Units laid out by make pnr. The block is far past 40,000 cells, so it is laid out unit by unit:
# every unit of cel_top, with the engines taken through their own units. A unit under 40,000 cells in
# the large build is laid out at the large build's size, and the larger ones at the small build's
# (CEL_SMALL).
PNR_UNITS_LARGE := cel_code_table cel_regs cel_axi_mgr cel_chan_port cel_fb_bank cel_rl_tracker \
  cel_t1_code_copy cel_t1_frame_ctrl cel_t1_lfsr_bank cel_t1_prep cel_t1_sched cel_t1_unload \
  cel_t1_word_pipe cel_t1_count cel_t2_frame cel_t2_sched
PNR_UNITS_SMALL := cel_log_buffers cel_job_mgr cel_frame_buf cel_recovery_seq cel_precheck \
  cel_out_check cel_err_log cel_encoder $(filter-out $(PNR_UNITS_LARGE),$(T1_UNITS) $(T2_UNITS))
PNR_UNITS := $(PNR_UNITS_LARGE) $(PNR_UNITS_SMALL)
pnr_build = $(if $(filter $(PNR_UNITS_SMALL),$(1)),small,large)

# parameters that a unit takes from its parent, at the build's values
PNR_PARAMS_cel_code_table := NUM_READERS 8
PNR_PARAMS_cel_fb_bank := NUM_REQ 13 NUM_WRITERS 4
PNR_PARAMS_cel_err_log := SOURCES 26

PNR_UTILIZATION := 50

# The code table core is taller than wide and not much larger than its four macros (166.6 µm
# tall), because a square core at 40 % took the detailed router past 7 GB.
PNR_UTILIZATION_cel_code_table := 65
PNR_ASPECT_cel_code_table := 1.5

# The register file (2,346 pins) and the AXI manager (1,912 pins) need more edge than a core at 50 %
# has, so they are laid out at 30 %.
PNR_UTILIZATION_cel_regs := 30
PNR_UTILIZATION_cel_axi_mgr := 30
# The bank is mostly macros. At 55 % its core is 147 µm wide against 187 µm at 40 %, which shortens
# its clock tree, and at 65 % the macro placer finds no tiling.
PNR_UTILIZATION_cel_fb_bank := 55

# The pin placer needs about 0.1 µm of core edge per port bit, so a unit with many ports for its
# cells is laid out at the utilization that gives its edge room for them.
PNR_UTILIZATION_cel_recovery_seq := 40
PNR_UTILIZATION_cel_t1_word_pipe := 25
PNR_UTILIZATION_cel_t1_edge_mem := 18
PNR_UTILIZATION_cel_t1_front := 18
PNR_UTILIZATION_cel_t1_vn := 13
PNR_UTILIZATION_cel_t1_back := 11
PNR_UTILIZATION_cel_t2_frame := 6
PNR_UTILIZATION_cel_t1_count := 40
PNR_UTILIZATION_cel_t2_pass1 := 22
PNR_UTILIZATION_cel_t2_pass2 := 30

# Hold repair of the tier-2 scheduler stops at zero slack on flops that drive a register file's
# write data directly, and the routed parasitics left one of them at -0.6 ps, so it repairs to 20 ps.
PNR_HOLD_MARGIN_cel_t2_sched := 20
