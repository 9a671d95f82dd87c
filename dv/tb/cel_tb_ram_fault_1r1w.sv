module cel_tb_ram_fault_1r1w
  import cel_macro_pkg::*;
  import cel_tb_pkg::*;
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
  localparam macro_e MACRO = cheapest_macro(1'b1, WIDTH, DEPTH);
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
  end

  // faults due on this falling edge, then the flips in whatever holds the word
  always @(negedge i_clk) begin
    if (open_faults != 0) begin
      due_word.delete();
      due_bit.delete();
      foreach (faults[i]) begin
        if (!faults[i].done && faults[i].ram == id) begin
          bit due;
          int word;
          if (faults[i].on_read) begin
            word = int'(i_raddr);
            due  = i_read && (faults[i].word < 0 || faults[i].word == word);
          end else begin
            word = faults[i].word;
            due  = (cycle >= faults[i].due);
          end
          if (due) begin
            due_word.push_back(word);
            due_bit.push_back(faults[i].bit_a);
            if (faults[i].bit_b >= 0) begin
              due_word.push_back(word);
              due_bit.push_back(faults[i].bit_b);
            end
            faults[i].done = 1;
            faults[i].done_at = cycle;
            faults[i].done_word = word;
            open_faults--;
            $display("ram fault: [%0d] %s word %0d bits %0d %0d", cycle, name, word,
                     faults[i].bit_a, faults[i].bit_b);
          end
        end
      end
      if (due_word.size() != 0) begin
        flips_applied += due_word.size();
        ->flip_event;
      end
    end
  end

  if (FLOPS) begin : g_flop_fault
    always @(flip_event) begin
      foreach (due_word[k]) g_flops.mem_r[due_word[k]][due_bit[k]] ^= 1'b1;
    end
  end else begin : g_macro_fault
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          REGFILE_32X46: begin : g_32x46
            always @(flip_event) begin
              foreach (due_word[k]) begin
                if (due_word[k] / TILE_D == r && due_bit[k] / TILE_W == c) begin
                  g_macros.g_row[r].g_col[c].g_32x46.u_macro.mem_r[due_word[k]%TILE_D][due_bit[k]%TILE_W] ^= 1'b1;
                end
              end
            end
          end
          REGFILE_64X64: begin : g_64x64
            always @(flip_event) begin
              foreach (due_word[k]) begin
                if (due_word[k] / TILE_D == r && due_bit[k] / TILE_W == c) begin
                  g_macros.g_row[r].g_col[c].g_64x64.u_macro.mem_r[due_word[k]%TILE_D][due_bit[k]%TILE_W] ^= 1'b1;
                end
              end
            end
          end
          REGFILE_128X64: begin : g_128x64
            always @(flip_event) begin
              foreach (due_word[k]) begin
                if (due_word[k] / TILE_D == r && due_bit[k] / TILE_W == c) begin
                  g_macros.g_row[r].g_col[c].g_128x64.u_macro.mem_r[due_word[k]%TILE_D][due_bit[k]%TILE_W] ^= 1'b1;
                end
              end
            end
          end
          default: begin : g_none
          end
        endcase
      end
    end
  end

endmodule
