`define CEL_TB_TWO_PORT 1'b0
`define CEL_TB_RAM_TILES \
  RAM_64X21: begin : g_64x21 `CEL_TB_FLIP_TILE(g_64x21) end \
  RAM_64X25: begin : g_64x25 `CEL_TB_FLIP_TILE(g_64x25) end \
  RAM_64X28: begin : g_64x28 `CEL_TB_FLIP_TILE(g_64x28) end \
  RAM_128X64: begin : g_128x64 `CEL_TB_FLIP_TILE(g_128x64) end \
  RAM_256X32: begin : g_256x32 `CEL_TB_FLIP_TILE(g_256x32) end \
  RAM_256X34: begin : g_256x34 `CEL_TB_FLIP_TILE(g_256x34) end \
  RAM_256X256: begin : g_256x256 `CEL_TB_FLIP_TILE(g_256x256) end \
  RAM_2048X39: begin : g_2048x39 `CEL_TB_FLIP_TILE(g_2048x39) end

module cel_tb_ram_fault_1rw
`include "cel_tb_ram_fault_body.svh"
