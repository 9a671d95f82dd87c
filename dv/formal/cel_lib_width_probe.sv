module cel_lib_width_probe #(
    parameter string       UNIT  = "",
    parameter int unsigned WIDTH = 0
) ();

  $info("cel_lib_width %s %0d", UNIT, WIDTH);

endmodule

bind cel_secded_word cel_lib_width_probe #(
    .UNIT ("secded_word"),
    .WIDTH(WIDTH)
) u_width_probe ();

bind cel_crc32c cel_lib_width_probe #(
    .UNIT ("crc32c"),
    .WIDTH(W)
) u_width_probe ();
