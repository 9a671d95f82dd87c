module fakeregfile_128x64 #(
    localparam int unsigned WIDTH  = 64,
    localparam int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = 7
) (
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // masked write
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

  // with one clock on both ports, a read of the word being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_r <= mem_r[raddr_in];
    end
  end

  assign rdata_out = rdata_r;

endmodule
