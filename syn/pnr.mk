# units laid out by make pnr, in this order, each from its own synthesis of the large build
PNR_UNITS := cel_code_table cel_regs cel_axi_mgr cel_chan_port cel_fb_bank cel_rl_tracker

# parameters that a unit takes from its parent, at the large build's values
PNR_PARAMS_cel_code_table := NUM_READERS 8
PNR_PARAMS_cel_fb_bank := NUM_REQ 13 NUM_WRITERS 4

# The code table core is taller than wide and not much larger than its four macros (166.6 µm
# tall), because a square core at 40 % took the detailed router past 7 GB.
PNR_UTILIZATION_cel_code_table := 65
PNR_ASPECT_cel_code_table := 1.5

# The register file (2,346 pins) and the AXI manager (1,912 pins) need more edge than a core at 50 %
# has, so they are laid out at 30 %.
PNR_UTILIZATION_cel_regs := 30
PNR_UTILIZATION_cel_axi_mgr := 30
PNR_UTILIZATION_cel_chan_port := 50
PNR_UTILIZATION_cel_fb_bank := 40
PNR_UTILIZATION_cel_rl_tracker := 50
