module cel_circ_shift #(
    parameter int unsigned LANES = 256,
    parameter int unsigned LANE_W = 1,
    parameter int unsigned STAGES = 1,
    parameter bit INVERSE = 1'b0,
    localparam int unsigned SHIFT_W = $clog2(LANES),
    localparam int unsigned DATA_W = LANES * LANE_W
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic [SHIFT_W-1:0] i_shift,
    input  logic [ DATA_W-1:0] i_data,
    output logic               o_valid,
    output logic [ DATA_W-1:0] o_data
);

  localparam int unsigned LEVELS = SHIFT_W;

  // Registers after mux level l: the s-th register closes level ceil(LEVELS * s / STAGES),
  // so the output is always registered when STAGES > 0.
  function automatic int unsigned regs_after(int unsigned level);
    int unsigned count;
    count = 0;
    for (int unsigned stage = 1; stage <= STAGES; stage++) begin
      if ((LEVELS * stage + STAGES - 1) / STAGES == level + 1) begin
        count++;
      end
    end
    return count;
  endfunction

  logic [LEVELS:0][ DATA_W-1:0] level_data;
  logic [LEVELS:0][SHIFT_W-1:0] level_shift;
  logic [LEVELS:0]              level_valid;

  assign level_data[0]  = i_data;
  assign level_shift[0] = i_shift;
  assign level_valid[0] = i_valid;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned REGS = regs_after(l);
    localparam int unsigned MOVE = (1 << l) * LANE_W;

    logic [DATA_W-1:0] rotated;
    logic [DATA_W-1:0] muxed;

    // forward moves lane r+2^l to lane r, inverse moves lane r to lane r+2^l
    if (!INVERSE) begin : g_forward
      assign rotated = {level_data[l][MOVE-1:0], level_data[l][DATA_W-1:MOVE]};
    end else begin : g_inverse
      assign rotated = {level_data[l][DATA_W-MOVE-1:0], level_data[l][DATA_W-1:DATA_W-MOVE]};
    end

    assign muxed = level_shift[l][l] ? rotated : level_data[l];

    if (REGS == 0) begin : g_comb
      assign level_data[l+1]  = muxed;
      assign level_shift[l+1] = level_shift[l];
      assign level_valid[l+1] = level_valid[l];
    end else begin : g_reg
      logic [REGS-1:0][ DATA_W-1:0] data_r;
      logic [REGS-1:0][SHIFT_W-1:0] shift_r;
      logic [REGS-1:0]              valid_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r <= '0;
        end else begin
          valid_r[0] <= level_valid[l];
          for (int unsigned r = 1; r < REGS; r++) begin
            valid_r[r] <= valid_r[r-1];
          end
        end
      end

      always_ff @(posedge i_clk) begin
        data_r[0]  <= muxed;
        shift_r[0] <= level_shift[l];
        for (int unsigned r = 1; r < REGS; r++) begin
          data_r[r]  <= data_r[r-1];
          shift_r[r] <= shift_r[r-1];
        end
      end

      assign level_data[l+1]  = data_r[REGS-1];
      assign level_shift[l+1] = shift_r[REGS-1];
      assign level_valid[l+1] = valid_r[REGS-1];
    end
  end

  logic [SHIFT_W-1:0] unused_shift;

  assign unused_shift = level_shift[LEVELS];
  assign o_data = level_data[LEVELS];
  assign o_valid = level_valid[LEVELS];

  if (LANES < 2 || (1 << SHIFT_W) != LANES) begin : g_bad_lanes
    $error("cel_circ_shift: LANES must be a power of two, at least 2");
  end
  if (STAGES > 3) begin : g_bad_stages
    $error("cel_circ_shift: STAGES must be 0 to 3");
  end

  if (STAGES > 0) begin : g_check
    a_valid_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##STAGES o_valid);
  end

endmodule
