`define CEL_TB_TWO_PORT 1'b1
`define CEL_TB_RAM_TILES \
  REGFILE_32X46: begin : g_32x46 `CEL_TB_FLIP_TILE(g_32x46) end \
  REGFILE_64X64: begin : g_64x64 `CEL_TB_FLIP_TILE(g_64x64) end \
  REGFILE_128X64: begin : g_128x64 `CEL_TB_FLIP_TILE(g_128x64) end

module cel_tb_ram_fault_1r1w
`include "cel_tb_ram_fault_body.svh"
