module cel_fb_addr
  import cel_pkg::*;
#(
    localparam int unsigned PLANE_IDX_W = $clog2(FB_PLANES),
    localparam int unsigned BANK_W = $clog2(FB_BANKS),
    localparam int unsigned ROWS_PER_PLANE = (FB_PLANE_WORDS + FB_BANKS - 2) / FB_BANKS + 1,
    localparam int unsigned BANK_ROW_W = $clog2(FB_PLANES * ROWS_PER_PLANE)
) (
    input  logic [PLANE_IDX_W-1:0] i_plane,
    input  logic [  FB_WORD_W-1:0] i_word,
    output logic [     BANK_W-1:0] o_bank,
    output logic [ BANK_ROW_W-1:0] o_row
);

  // Word w of plane q sits at position w + (q mod FB_BANKS), so that word w of neighbouring
  // planes lands in different banks and the three planes of a recovery slot read in parallel.
  logic [FB_WORD_W:0] position;

  assign position = (FB_WORD_W + 1)'(i_word) + (FB_WORD_W + 1)'(i_plane[BANK_W-1:0]);
  assign o_bank = position[BANK_W-1:0];
  assign o_row = BANK_ROW_W'(i_plane) * BANK_ROW_W'(ROWS_PER_PLANE) + BANK_ROW_W'(position >> BANK_W);

  if ((1 << BANK_W) != FB_BANKS) begin : g_bad_banks
    $error("cel_fb_addr: FB_BANKS must be a power of two");
  end

endmodule
