// A tier-1 engine alone, built as the top-level bench builds it: a hierarchical block with the
// fault hook bound into every RAM. The engine idles, so only the hook's own bookkeeping is seen.
module cel_tb_hook_probe
  import cel_pkg::*;
  import cel_tb_ram_fault_pkg::*;
;

  localparam int unsigned ENGINE_RAMS = 34;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle_count = 0;
  int              failures = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    cel_ram_fault_set_cycle(longint'(cycle_count + 1));
  end

  cel_t1_engine u_engine (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_k             ('0),
      .i_beta          ('0),
      .i_alpha         ('0),
      .i_iter_cap      ('0),
      .i_seed          ('0),
      .i_bcast_valid   (1'b0),
      .i_bcast         ('0),
      .o_bcast_ack     (),
      .i_load_valid    (1'b0),
      .o_load_ready    (),
      .i_load_job      ('0),
      .i_load_col      ('0),
      .i_load_data     ('0),
      .i_load_last     (1'b0),
      .i_stop          (1'b0),
      .i_stop_slot     ('0),
      .o_result_valid  (),
      .i_result_ready  (1'b1),
      .o_result        (),
      .o_unload_valid  (),
      .i_unload_ready  (1'b1),
      .o_unload_col    (),
      .o_unload_data   (),
      .o_unload_last   (),
      .o_unload_slot   (),
      .o_busy          (),
      .o_ecc_error     (),
      .o_edge_error    (),
      .o_frame_error   (),
      .o_copy_corrected(),
      .o_copy_failed   (),
      .o_copy_bad      ()
  );

  function automatic void expect_true(bit condition, string what);
    if (!condition) begin
      $display("ERROR: hook probe: %s", what);
      failures++;
    end
  endfunction

  // Three flips at given cycles must be placed by the hooks inside the block, under the names of
  // the design hierarchy. A flip on the next read of a memory that the idle engine never reads
  // must stay open, and the end-of-test check must report it.
  initial begin
    int rams;
    int reported;
    int found;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    rams = cel_ram_fault_rams();
    expect_true(rams == ENGINE_RAMS, $sformatf("%0d RAMs registered, expected %0d", rams,
                                               ENGINE_RAMS));
    expect_true(ram_flip_at("u_engine.u_edges.g_bank[0].u_ram", 3, 0, 1, 20), "edge flip refused");
    expect_true(ram_flip_at("u_engine.u_mem.g_buf[1].g_bank[2].u_ram", 4, 7, -1, 25),
                "frame flip refused");
    expect_true(ram_flip_at("u_engine.u_code.u_words", 5, 9, 10, 30), "code copy flip refused");
    expect_true(ram_flip_on_read("u_engine.u_code.u_starts", -1, 1, -1), "reach flip refused");
    repeat (40) @(posedge clk);
    expect_true(ram_faults_open() == 1, $sformatf("%0d flips open, expected 1", ram_faults_open()));
    expect_true(ram_flips_applied() == 5, $sformatf("%0d bits flipped, expected 5",
                                                    ram_flips_applied()));
    expect_true(ram_fault_placed_at(0) == 20 && ram_fault_placed_at(3) == -1,
                "cycles of the placed and the open flip");
    found = 0;
    for (int i = 0; i < ram_count(); i++) begin
      if (ram_name(i) == "cel_tb_hook_probe.u_engine.u_code.u_words.u_ram") begin
        found++;
        expect_true(ram_width(i) == 192 && ram_depth(i) == 1280,
                    $sformatf("code copy of %0d x %0d bits", ram_depth(i), ram_width(i)));
      end
    end
    expect_true(found == 1, $sformatf("code copy registered %0d times", found));
    reported = cel_tb_pkg::errors;
    ram_faults_check();
    expect_true(cel_tb_pkg::errors == reported + 1, "the open flip was not reported");
    if (failures == 0) begin
      $display("PASS: tb-hook-probe");
      $finish;
    end else begin
      $display("FAIL: tb-hook-probe: %0d errors", failures);
      $fatal(1);
    end
  end

endmodule
