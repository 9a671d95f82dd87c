module cel_lib_width_probe #(
    parameter string       UNIT  = "",
    parameter int unsigned WIDTH = 0,
    parameter int unsigned GROUP = 0
) ();

  if (GROUP != 0) begin : g_group
    $info("cel_lib_width %s %0d,%0d", UNIT, WIDTH, GROUP);
  end else begin : g_width
    $info("cel_lib_width %s %0d", UNIT, WIDTH);
  end

endmodule

bind cel_secded_word cel_lib_width_probe #(
    .UNIT ("secded_word"),
    .WIDTH(WIDTH)
) u_width_probe ();

bind cel_crc32c cel_lib_width_probe #(
    .UNIT ("crc32c"),
    .WIDTH(W)
) u_width_probe ();

bind cel_sram_parity_1r1w cel_lib_width_probe #(
    .UNIT ("parity"),
    .WIDTH(WIDTH),
    .GROUP(GROUP_W)
) u_width_probe ();

