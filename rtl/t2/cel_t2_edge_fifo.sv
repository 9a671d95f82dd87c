module cel_t2_edge_fifo
  import cel_pkg::*;
  import cel_t2_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input logic                           i_push_next,
    input logic [SLOTS-1:0][Z*EDGE_W-1:0] i_push_data,

    input  logic                           i_pop_next,
    output logic [SLOTS-1:0][Z*EDGE_W-1:0] o_data,
    output logic [SLOTS-1:0]               o_single,
    output logic [SLOTS-1:0]               o_double
);

  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [FIFO_ADDR_W-1:0] LAST = FIFO_ADDR_W'(FIFO_DEPTH - 1);

  logic [FIFO_ADDR_W-1:0] write_ptr_r;
  logic [FIFO_ADDR_W-1:0] read_ptr_r;
  logic [    COUNT_W-1:0] count_r;
  logic [      SLOTS-1:0] unused_valid;

  // pointers move with the requests, a cycle ahead of the ram ports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      if (i_push_next) begin
        write_ptr_r <= (write_ptr_r == LAST) ? '0 : write_ptr_r + 1'b1;
      end
      if (i_pop_next) begin
        read_ptr_r <= (read_ptr_r == LAST) ? '0 : read_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_push_next) - COUNT_W'(i_pop_next);
    end
  end

  // the decoder is not registered, so a word is ready two cycles after its request
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    cel_t2_ecc_ram #(
        .WIDTH  (Z * EDGE_W),
        .DEPTH  (FIFO_DEPTH),
        .OUT_REG(1'b0)
    ) u_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_we_next   (i_push_next),
        .i_waddr_next(write_ptr_r),
        .i_wdata     (i_push_data[s]),
        .i_re_next   (i_pop_next),
        .i_raddr_next(read_ptr_r),
        .o_valid     (unused_valid[s]),
        .o_rdata     (o_data[s]),
        .o_single    (o_single[s]),
        .o_double    (o_double[s])
    );
  end

  // assertions
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_pop_next && !i_clear) |-> count_r != '0);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= FIFO_DEPTH);

endmodule
