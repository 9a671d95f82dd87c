module cel_secded_word
  import cel_hsiao_pkg::*;
#(
    parameter  int unsigned WIDTH   = 64,
    parameter  bit          OUT_REG = 1'b0,
    localparam int unsigned GROUPS  = (WIDTH + SECDED_DATA_W - 1) / SECDED_DATA_W,
    localparam int unsigned CHECK_W = GROUPS * SECDED_CHECK_W
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [  WIDTH-1:0] i_wdata,
    output logic [CHECK_W-1:0] o_wcheck,
    input  logic               i_rvalid,
    input  logic [  WIDTH-1:0] i_rdata,
    input  logic [CHECK_W-1:0] i_rcheck,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_corrected,
    output logic               o_uncorrectable
);

  localparam int unsigned PAD_W = GROUPS * SECDED_DATA_W;

  logic [ PAD_W-1:0] wdata_pad;
  logic [ PAD_W-1:0] rdata_pad;
  logic [ PAD_W-1:0] fixed_pad;
  logic [GROUPS-1:0] single;
  logic [GROUPS-1:0] double;
  logic              pad_hit;
  logic [ WIDTH-1:0] fixed;
  logic              corrected;
  logic              uncorrectable;

  assign wdata_pad = PAD_W'(i_wdata);
  assign rdata_pad = PAD_W'(i_rdata);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic unused_valid;

    cel_secded_enc u_enc (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (wdata_pad[g*SECDED_DATA_W+:SECDED_DATA_W]),
        .o_check(o_wcheck[g*SECDED_CHECK_W+:SECDED_CHECK_W])
    );

    cel_secded_dec #(
        .OUT_REG(1'b0)
    ) u_dec (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (i_rvalid),
        .i_data  (rdata_pad[g*SECDED_DATA_W+:SECDED_DATA_W]),
        .i_check (i_rcheck[g*SECDED_CHECK_W+:SECDED_CHECK_W]),
        .o_valid (unused_valid),
        .o_data  (fixed_pad[g*SECDED_DATA_W+:SECDED_DATA_W]),
        .o_single(single[g]),
        .o_double(double[g])
    );
  end

  // The padding of the last group is never stored, so a correction that lands in it comes from
  // three or more flipped bits and is reported as uncorrectable.
  if (PAD_W > WIDTH) begin : g_pad
    assign pad_hit = i_rvalid && (|fixed_pad[PAD_W-1:WIDTH]);
  end else begin : g_no_pad
    assign pad_hit = 1'b0;
  end

  assign fixed = fixed_pad[WIDTH-1:0];
  assign uncorrectable = (|double) || pad_hit;
  assign corrected = (|single) && !uncorrectable;

  if (OUT_REG) begin : g_reg
    logic [WIDTH-1:0] rdata_r;
    logic             corrected_r;
    logic             uncorrectable_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        corrected_r     <= 1'b0;
        uncorrectable_r <= 1'b0;
      end else begin
        corrected_r     <= corrected;
        uncorrectable_r <= uncorrectable;
      end
    end

    // read data holds between reads, as it does at the RAM
    always_ff @(posedge i_clk) begin
      if (i_rvalid) begin
        rdata_r <= fixed;
      end
    end

    assign o_rdata         = rdata_r;
    assign o_corrected     = corrected_r;
    assign o_uncorrectable = uncorrectable_r;
  end else begin : g_comb
    assign o_rdata         = fixed;
    assign o_corrected     = corrected;
    assign o_uncorrectable = uncorrectable;
  end

  a_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_corrected && o_uncorrectable));

endmodule
