longint unsigned irq_rises[$];
logic irq_before = 1'b0;

always @(posedge clk) begin
  if (rst_n && irq && !irq_before) irq_rises.push_back(cycle);
  irq_before <= irq;
end

// dual-diagonal code with the given information column weights
function automatic cel_tb_code synthetic_code(string name, int mb, int kb, int weight5,
                                              int weight4);
  cel_tb_code code = new;
  code.name = name;
  code.mb   = mb;
  code.kb   = kb;
  code.nb   = kb + mb;
  for (int j = 0; j < kb; j++) begin
    int weight = j < weight5 ? 5 : (j < weight5 + weight4 ? 4 : 3);
    int first = (j * 5) % mb;
    int rows[$];
    for (int k = 0; k < weight; k++) rows.push_back((first + k) % mb);
    rows.sort();
    foreach (rows[k]) begin
      code.row.push_back(rows[k]);
      code.col.push_back(j);
      code.shift.push_back((j * 37 + k * 91) % 256);
    end
  end
  code.row.push_back(0);
  code.col.push_back(kb);
  code.shift.push_back(1);
  code.row.push_back(mb / 2);
  code.col.push_back(kb);
  code.shift.push_back(0);
  code.row.push_back(mb - 1);
  code.col.push_back(kb);
  code.shift.push_back(1);
  for (int t = 1; t < mb; t++) begin
    code.row.push_back(t - 1);
    code.col.push_back(kb + t);
    code.shift.push_back(0);
    code.row.push_back(t);
    code.col.push_back(kb + t);
    code.shift.push_back(0);
  end
  code.count = code.row.size();
  return code;
endfunction

task automatic expect_irq(bit level, string what);
  wait_cycles(2);
  if (irq !== level) tb_error($sformatf("o_irq %0d %s, expected %0d", irq, what, level));
endtask

// loads a code that the table must refuse with the given reason
task automatic refuse_code(int id, cel_tb_code code, int reason);
  logic [31:0] ctrl;
  logic [31:0] status;
  fw_write_code(id, code);
  u_apb.write_ok(code_ctrl_reg(id), 1);
  slot_code[id] = null;
  fw_wait_code(id, ctrl);
  if (ctrl[0] || !ctrl[2] || ctrl[7:4] != reason)
    tb_error($sformatf("code with reason %0d: CODE_CTRL %08x", reason, ctrl));
  u_apb.read_ok(REG_IRQ_STATUS, status);
  if (!status[IRQ_CODE_REFUSED])
    tb_error($sformatf("IRQ_STATUS %08x after a refused code", status));
  expect_irq(1, "after a refused code with its enable set");
  u_apb.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_CODE_REFUSED));
  expect_irq(0, "after the code-refused bit was cleared");
endtask

task automatic test_irq();
  cel_tb_job job;
  cel_tb_code good = code_file("code_mb9.txt");
  cel_tb_code bad;
  logic [31:0] status;
  longint unsigned entry_addr;
  longint written;
  start_test();
  fw_load_code(0, good);
  u_apb.expect_read(REG_IRQ_STATUS, 32'hFF, 32'h0, "IRQ_STATUS after code load");
  expect_irq(0, "with nothing pending");

  // completion posted, masked
  job = new_write(RING_HOST, 0, 1, 2, 16);
  fw_submit(job);
  fw_drain(20_000);
  wait_cycles(200);
  u_apb.read_ok(REG_IRQ_STATUS, status);
  if (status[7:0] != 8'h01) tb_error($sformatf("IRQ_STATUS %08x after one completion", status));
  if (irq_rises.size() != 0) tb_error("o_irq rose while IRQ_ENABLE is zero");
  u_apb.write_ok(REG_IRQ_ENABLE, 32'h11);
  u_apb.expect_read(REG_IRQ_ENABLE, 32'hFF, 32'h11, "IRQ_ENABLE");
  expect_irq(1, "with completion posted enabled");

  // write one to clear, zero has no effect
  u_apb.write_ok(REG_IRQ_STATUS, 32'h0);
  expect_irq(1, "after writing zero to IRQ_STATUS");
  u_apb.write_ok(REG_IRQ_STATUS, 32'h1);
  expect_irq(0, "after clearing completion posted");
  u_apb.expect_read(REG_IRQ_STATUS, 32'hFF, 32'h0, "IRQ_STATUS after clear");

  // the interrupt follows the write response of the completion entry
  irq_rises.delete();
  entry_addr = cq_base + 64'(cq_head) * CPL_BYTES;
  job = new_write(RING_GC, 0, NUM_CHANNELS - 1, 5, 64);
  fw_submit(job);
  fw_drain(20_000);
  wait_cycles(200);
  written = -1;
  foreach (u_mem.b_done[i])
    if (u_mem.b_done[i].addr <= entry_addr && u_mem.b_done[i].addr + 32 > entry_addr)
      written = longint'(u_mem.b_done[i].ready_at);
  if (written < 0) tb_error("no write response seen for the completion entry");
  else if (irq_rises.size() == 0) tb_error("o_irq did not rise for the second completion");
  else if (irq_rises[0] <= written)
    tb_error(
        $sformatf(
        "o_irq rose at %0d, the completion write was acknowledged at %0d", irq_rises[0], written));
  u_apb.write_ok(REG_IRQ_STATUS, 32'h1);
  expect_irq(0, "after clearing completion posted again");

  // code refused for each reason, every other rule kept
  refuse_code(3, synthetic_code("mb 7", 7, 3, 0, 0), 1);
  refuse_code(3, synthetic_code("nb 161", 9, 152, 0, 0), 2);
  bad = synthetic_code("705 circulants", 16, 144, 96, 48);
  if (bad.count != 705) tb_error($sformatf("synthetic code has %0d circulants", bad.count));
  refuse_code(3, bad, 3);
  bad = good.drop_columns(0);
  bad.row[10] = good.row[11];
  bad.col[10] = good.col[11];
  bad.shift[10] = good.shift[11];
  bad.row[11] = good.row[10];
  bad.col[11] = good.col[10];
  bad.shift[11] = good.shift[10];
  refuse_code(3, bad, 4);
  bad = good.drop_columns(0);
  bad.shift[bad.count-1] = 7;
  refuse_code(3, bad, 5);
  bad = good.drop_columns(0);
  for (int e = 0; e < bad.count; e++) begin
    if (bad.col[e] == 0) begin
      bad.row.delete(e);
      bad.col.delete(e);
      bad.shift.delete(e);
      bad.count--;
      break;
    end
  end
  refuse_code(3, bad, 6);

  // a job on the refused code, with only completion posted enabled
  u_apb.write_ok(REG_IRQ_ENABLE, 32'h1);
  job = new_write(RING_HOST, 3, 0, 1, 0);
  job.allowed = mask_of(ST_BAD_CODE);
  fw_submit(job);
  fw_drain(20_000);
  wait_cycles(200);
  expect_irq(1, "after a BAD_CODE completion");
  u_apb.write_ok(REG_IRQ_STATUS, 32'hFF);
  expect_irq(0, "after clearing every cause");
  u_apb.expect_read(REG_IRQ_STATUS, 32'hFF, 32'h0, "IRQ_STATUS at the end");
endtask
