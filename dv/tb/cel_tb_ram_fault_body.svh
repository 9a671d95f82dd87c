// included after the module name by both RAM fault hooks, each of which first defines
// CEL_TB_TWO_PORT and CEL_TB_RAM_TILES (the case items of its wrapper's macro tiles)
  import cel_macro_pkg::*;
  import cel_tb_ram_fault_pkg::*;
#(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              i_clk,
    input logic              i_read,
    input logic [ADDR_W-1:0] i_raddr
);

  // storage of the wrapper this hook is bound into, chosen as the wrapper chooses it
`ifdef CEL_SRAM_BEHAVIOURAL
  localparam bit FLOPS = 1'b1;
`else
  localparam bit FLOPS = (WIDTH * DEPTH <= 4096);
`endif
  localparam macro_e MACRO = cheapest_macro(`CEL_TB_TWO_PORT, WIDTH, DEPTH);
  localparam int unsigned TILE_W = MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_D = MACRO_DEPTH[MACRO];
  localparam int unsigned COLS = tile_cols(MACRO, WIDTH);
  localparam int unsigned ROWS = tile_rows(MACRO, DEPTH);

  string name;
  int    id;
  event  flip_event;
  int    due_word[$];
  int    due_bit[$];

  // the wrapper's own name, without this instance
  initial begin
    name = $sformatf("%m");
    name = name.substr(0, name.len() - 1 - 11);
    id   = register_ram(name, WIDTH, DEPTH);
    name = cel_ram_fault_name(id);
  end

  // faults due on this falling edge, then the flips in whatever holds the word
  always @(negedge i_clk) begin
    if (cel_ram_fault_open() != 0) begin
      int              word;
      int              bit_a;
      int              bit_b;
      longint          at_cycle;
      due_word.delete();
      due_bit.delete();
      while (cel_ram_fault_take(
          id, int'(i_read), int'(i_raddr), word, bit_a, bit_b, at_cycle
      ) != 0) begin
        due_word.push_back(word);
        due_bit.push_back(bit_a);
        if (bit_b >= 0) begin
          due_word.push_back(word);
          due_bit.push_back(bit_b);
        end
        $display("ram fault: [%0d] %s word %0d bits %0d %0d", at_cycle, name, word, bit_a, bit_b);
      end
      if (due_word.size() != 0) ->flip_event;
    end
  end

  // one macro tile, by the generate name that the wrapper gives its type
`define CEL_TB_FLIP_TILE(tile) \
  always @(flip_event) begin \
    foreach (due_word[k]) begin \
      if (due_word[k] / TILE_D == r && due_bit[k] / TILE_W == c) begin \
        g_macros.g_row[r].g_col[c].tile.u_macro.mem_r[due_word[k]%TILE_D][due_bit[k]%TILE_W] ^= 1'b1; \
      end \
    end \
  end

  if (FLOPS) begin : g_flop_fault
    always @(flip_event) begin
      foreach (due_word[k]) g_flops.mem_r[due_word[k]][due_bit[k]] ^= 1'b1;
    end
  end else begin : g_macro_fault
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          `CEL_TB_RAM_TILES
          default: begin : g_none
          end
        endcase
      end
    end
  end

`undef CEL_TB_FLIP_TILE
`undef CEL_TB_RAM_TILES
`undef CEL_TB_TWO_PORT

endmodule
