function automatic real bit_error_rate(bit expected[], bit seen[]);
  int wrong = 0;
  foreach (expected[n]) if (expected[n] != seen[n]) wrong++;
  return real'(wrong) / real'(expected.size());
endfunction

// the die model alone: program every page type of a wordline, then sense it
task automatic test_nand_model();
  int count = 8 * (FRAME_DATA_BYTES + META_MAX_BYTES + CRC_BYTES) + 9 * Z;
  bit pages[3][];
  bit seen[];
  real fresh[3];
  real drifted;
  real tracked;
  int ones;
  bit [31:0] page;
  cel_tb_nand die_model = flash[0];
  start_test();
  for (int t = 0; t < 3; t++) begin
    pages[t] = new[count];
    foreach (pages[t][n]) pages[t][n] = rng.below(2);
    page = {4'h0, 2'(t), 10'd77, 16'd1234};
    die_model.write_page(3, page, pages[t], count);
    if (die_model.programmed_bits(3, page) != count)
      tb_error($sformatf("page type %0d: %0d bits programmed", t, die_model.programmed_bits(3, page)
               ));
  end

  // fresh cells at the default levels
  for (int t = 0; t < 3; t++) begin
    page = {4'h0, 2'(t), 10'd77, 16'd1234};
    die_model.sense(3, page, 0, count, seen);
    fresh[t] = bit_error_rate(pages[t], seen);
    $display("page type %0d: raw bit error rate %0.2e", t, fresh[t]);
    if (fresh[t] <= 0.0 || fresh[t] > 5e-3)
      tb_error($sformatf("page type %0d: fresh bit error rate %0.2e", t, fresh[t]));
    die_model.sense(3, page, 0, count, seen);
    if (bit_error_rate(pages[t], seen) != fresh[t])
      tb_error("two senses at one level differ: the thresholds are not fixed by the seed");
  end
  if (!(fresh[0] < fresh[2]))
    tb_error("the page read at one level is not cleaner than the page read at four");

  // retention lowers every state, and a lower read level follows it
  page = {4'h0, 2'd2, 10'd77, 16'd1234};
  die_model.retention[3] = 150.0;
  die_model.sense(3, page, 0, count, seen);
  drifted = bit_error_rate(pages[2], seen);
  die_model.sense(3, page, -6, count, seen);
  tracked = bit_error_rate(pages[2], seen);
  $display("upper page after drift: %0.2e at offset 0, %0.2e at offset -6", drifted, tracked);
  if (!(drifted > 3.0 * fresh[2]) || !(tracked < drifted))
    tb_error("retention drift is not seen, or a lower read level does not help");
  die_model.retention[3] = 0.0;

  // an erased page reads as ones
  die_model.sense(5, {4'h0, 2'd1, 10'd3, 16'd99}, 0, count, seen);
  ones = 0;
  foreach (seen[n]) ones += seen[n];
  if (ones < count - count / 100) tb_error($sformatf("erased page: %0d ones of %0d", ones, count));
endtask
