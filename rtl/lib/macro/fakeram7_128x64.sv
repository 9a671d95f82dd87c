module fakeram7_128x64 #(
    localparam int unsigned WIDTH  = 64,
    localparam int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = 7
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rd_r;

  // read data changes only on a read and holds through writes and idle cycles
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_r <= mem_r[addr_in];
    end
  end

  assign rd_out = rd_r;

endmodule
