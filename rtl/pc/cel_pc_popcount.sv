module cel_pc_popcount #(
    parameter  int unsigned WIDTH   = 256,
    parameter  int unsigned TAG_W   = 1,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic [  WIDTH-1:0] i_data,
    input  logic [  TAG_W-1:0] i_tag,
    output logic               o_valid,
    output logic [COUNT_W-1:0] o_count,
    output logic [  TAG_W-1:0] o_tag
);

  // two register stages: sixteen-bit group counts, then their sum
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = (WIDTH + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1);

  logic                                  valid1_r;
  logic                                  valid2_r;
  logic [ GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;
  logic [ GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_r;
  logic [  TAG_W-1:0]                    tag1_r;
  logic [  TAG_W-1:0]                    tag2_r;
  logic [COUNT_W-1:0]                    sum;
  logic [COUNT_W-1:0]                    sum_r;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_count[g] = '0;
      for (int unsigned b = 0; b < GROUP; b++) begin
        if (g * GROUP + b < WIDTH) begin
          group_count[g] = group_count[g] + GROUP_COUNT_W'(i_data[g*GROUP+b]);
        end
      end
    end
  end

  always_comb begin
    sum = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      sum = sum + COUNT_W'(group_count_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    group_count_r <= group_count;
    tag1_r        <= i_tag;
    sum_r         <= sum;
    tag2_r        <= tag1_r;
  end

  assign o_valid = valid2_r;
  assign o_count = sum_r;
  assign o_tag   = tag2_r;

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> 32'(o_count) <= WIDTH);

endmodule
