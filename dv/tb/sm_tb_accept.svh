// Release acceptance scenarios of tb_top: ring control and table access while halted

task wait_fetches(int unsigned count, string what);
  longint unsigned start;
  start = cycle;
  while (u_mem.ar_cmd_count < count) begin
    @(posedge clk);
    if (cycle - start > timeout_cycles)
      fail($sformatf("%s: %0d of %0d descriptor fetches", what, u_mem.ar_cmd_count, count));
  end
endtask

// Clearing CTRL.ENABLE while a command runs lets that command finish and
// fetches nothing more, even after the same tail is written again. Setting
// ENABLE again runs the queued commands, and a doorbell rung while one of
// them runs adds a fourth.
task test_enable_clear();
  reg_step_t steps[$];
  desc_t desc;
  desc_t copy;
  set_t set;
  check_word_t expected[$];
  bit [31:0] data;
  need_case();
  reg_override[REG_CMD_LOG2SIZE] = 3;
  reg_override[REG_CPL_LOG2SIZE] = 3;
  program_case();
  u_mem.wr_windows.push_back(u_mem.cpl_ring);
  first_command(desc, set);
  expected_output(desc, set, expected);
  for (int unsigned i = 0; i < 4; i++) begin
    copy = desc;
    copy.tag = desc.tag ^ (i << 24);
    write_desc(i, copy);
    expected_tags.push_back(copy.tag);
  end
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
  u_mem.clear_counters();
  submit(3);

  // stop fetching while the first command runs
  wait_fetches(1, "enable_clear");
  repeat ($urandom_range(2000, 10)) @(posedge clk);
  steps.push_back(step_write(REG_CTRL, 32'h0));
  reg_script(steps, "ENABLE cleared");
  wait_records(1, timeout_cycles);
  compare_words(expected, "output of the command running when ENABLE was cleared");
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE, 32'hF));
  steps.push_back(step_expect(REG_CMD_HEAD, 32'h1));
  steps.push_back(step_write(REG_CMD_TAIL, 32'h3));
  // still active and not halted, so the tables refuse access
  steps.push_back(step_write(REG_SET + SET_STRIDE * desc.op[10:8] + 4, 32'h3, RESP_SLVERR));
  steps.push_back(step_write(REG_CONST + 4 * set.consts, 32'h0, RESP_SLVERR));
  steps.push_back(step_expect(REG_SET + SET_STRIDE * desc.op[10:8] + 4,
                              shadow_value(REG_SET + SET_STRIDE * desc.op[10:8] + 4)));
  reg_script(steps, "disabled with two commands queued");
  reg_read(REG_CONST + 4 * set.consts, data, RESP_SLVERR);
  if (data != 0) fail($sformatf("refused CONST read returned 0x%08h", data));
  expect_no_fetch(10000, 1, "ENABLE clear and the same tail written again");
  steps.push_back(step_write(REG_CTRL, CTRL_RESUME));
  reg_script(steps, "RESUME with ENABLE clear and no halt");
  expect_no_fetch(10000, 1, "RESUME with ENABLE clear and no halt");

  // enable again, then ring for a fourth command while the second runs
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
  u_mem.clear_counters();
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE));
  reg_script(steps, "ENABLE set again");
  wait_fetches(1, "enable_clear after ENABLE");
  repeat ($urandom_range(2000, 10)) @(posedge clk);
  submit(4);
  wait_records(4, 4 * timeout_cycles);
  compare_words(expected, "output after ENABLE was set again");

  // the same tail once more starts nothing
  steps.push_back(step_write(REG_CMD_TAIL, 32'h4));
  reg_script(steps, "same tail after the last record");
  expect_no_fetch(5000, 4, "same tail written again when idle");
  finish_case();
endtask

// While the ring is halted with a command queued, SET, PRIME and CONST take
// writes and CONST reads return data. The host fills a parameter set that was
// invalid when the queued command was submitted, and after RESUME the command
// must run on it, bit-exact. RESUME written with ENABLE clear leaves the halt
// without fetching.
task test_set_write_while_halted();
  reg_step_t steps[$];
  desc_t desc;
  desc_t bad;
  desc_t good;
  set_t set;
  check_word_t expected[$];
  int unsigned source;
  int unsigned spare;
  int unsigned prime_addr;
  int unsigned const_addr;
  bit [31:0] bases;
  need_case();
  reg_override[REG_CMD_LOG2SIZE] = 2;
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  source = desc.op[10:8];
  spare  = 8;
  for (int unsigned s = 0; s < 8; s++)
    if (spare == 8 && shadow_value(REG_SET + SET_STRIDE * s) == 0) spare = s;
  if (spare == 8) fail("set_write_while_halted: every parameter set is in use");
  bases = shadow_value(REG_SET + SET_STRIDE * source + 8);
  prime_addr = REG_PRIME + PRIME_STRIDE * bases[4:0];
  const_addr = REG_CONST + 4 * set.consts;

  // a command on the empty set halts the ring, a copy on the same set waits
  bad = desc;
  bad.op[10:8] = spare[2:0];
  bad.tag = desc.tag ^ 32'h1000_0000;
  good = bad;
  good.tag = desc.tag ^ 32'h2000_0000;
  write_desc(0, bad);
  write_desc(1, good);
  expected_tags.push_back(bad.tag);
  expected_tags.push_back(good.tag);
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
  u_mem.clear_counters();
  submit(2);
  wait_records(1, timeout_cycles);
  expect_record(0, bad.tag, RECORD_BAD_PARAM, 32'h0, 64'h0, "command on an empty set");
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_HALTED, 32'hF));
  reg_script(steps, "halted with a command queued");
  expect_no_fetch(2000, 1, "halted with a command queued");

  // tables accept writes while halted
  for (int unsigned w = 0; w < 4; w++)
    steps.push_back(step_write(REG_SET + SET_STRIDE * spare + 4 * w,
                               shadow_value(REG_SET + SET_STRIDE * source + 4 * w)));
  for (int unsigned w = 0; w < 4; w++)
    steps.push_back(step_expect(REG_SET + SET_STRIDE * spare + 4 * w,
                                shadow_value(REG_SET + SET_STRIDE * source + 4 * w)));
  steps.push_back(step_write(prime_addr + 4, shadow_value(prime_addr + 4)));
  steps.push_back(step_expect(prime_addr + 4, shadow_value(prime_addr + 4)));
  steps.push_back(step_write(const_addr, shadow_value(const_addr)));
  steps.push_back(step_expect(const_addr, shadow_value(const_addr)));
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_HALTED, 32'hF));
  reg_script(steps, "table access while halted");

  // RESUME with ENABLE clear leaves the halt but fetches nothing until ENABLE is set
  steps.push_back(step_write(REG_IRQ_STATUS, IRQ_HALT));
  steps.push_back(step_write(REG_CTRL, CTRL_RESUME));
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE, 32'hF));
  reg_script(steps, "RESUME with ENABLE clear");
  halt_seen = 1'b0;
  expect_no_fetch(3000, 1, "RESUME with ENABLE clear");
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE));
  reg_script(steps, "ENABLE after RESUME");
  wait_records(2, timeout_cycles);
  expect_record(1, good.tag, RECORD_DONE, 32'h0, 64'h0, "command on the set written while halted");
  compare_words(expected, "output on the set written while halted");
  finish_case();
endtask

// SLVERR on the record write of a command that computed its result. The
// output is complete, the engine stops with FATAL and CMD_HEAD and CPL_TAIL
// unchanged, FATAL_CLEAR writes the refused record again with its CYCLES, and
// a copy of the command queued behind it then runs bit-exact.
task test_fatal_after_command();
  reg_step_t steps[$];
  desc_t desc;
  desc_t second;
  set_t set;
  check_word_t expected[$];
  bit [31:0] status;
  bit [31:0] info;
  longint unsigned start;
  need_case();
  reg_override[REG_CMD_LOG2SIZE] = 2;
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  second = desc;
  second.tag = desc.tag ^ 32'h0100_0000;
  write_desc(1, second);
  u_mem.err_wr_enable = 1'b1;
  u_mem.err_wr_window.lo = cpl_base;
  u_mem.err_wr_window.hi = cpl_base + RECORD_BYTES;
  u_mem.err_wr_matches = 0;
  u_mem.err_after = 1;
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
  u_mem.clear_counters();
  submit(2);

  start = cycle;
  forever begin
    reg_read(REG_STATUS, status);
    if (status[3]) break;
    if (cycle - start > timeout_cycles) fail("STATUS.FATAL not set after a record write error");
    repeat (64) @(posedge clk);
  end
  info = err_info_word(1'b1, u_mem.err_resp);
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_FATAL, 32'hF));
  steps.push_back(step_expect(REG_IRQ_STATUS, IRQ_FATAL, IRQ_FATAL));
  steps.push_back(step_expect(REG_CMD_HEAD, 32'h0));
  steps.push_back(step_expect(REG_CPL_TAIL, 32'h0));
  push_err_regs(steps, info, cpl_base);
  // active and not halted, so the tables refuse writes
  steps.push_back(step_write(REG_SET + SET_STRIDE * desc.op[10:8] + 4, 32'h3, RESP_SLVERR));
  steps.push_back(step_expect(REG_SET + SET_STRIDE * desc.op[10:8] + 4,
                              shadow_value(REG_SET + SET_STRIDE * desc.op[10:8] + 4)));
  reg_script(steps, "record write error after a computed command");
  if ((shadow_value(REG_IRQ_ENABLE) & IRQ_FATAL) != 0 && irq !== 1'b1)
    fail("irq low with STATUS.FATAL set and IRQ_ENABLE.FATAL set");
  expect_no_fetch(5000, 0, "fatal after a computed command");
  if (u_mem.refused_words.num() != RECORD_BYTES / 4) fail("refused record not captured");
  compare_words(expected, "output of the command whose record failed");

  // the same record again, then the queued copy
  u_mem.err_wr_enable = 1'b0;
  u_mem.fill(cpl_base, RECORD_BYTES / 4, 32'hA5A5_A5A5);
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
  expected_tags.push_back(desc.tag);
  expected_tags.push_back(second.tag);
  steps.push_back(step_write(REG_IRQ_STATUS, IRQ_FATAL));
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE | CTRL_FATAL_CLEAR));
  reg_script(steps, "fatal clear");
  wait_records(2, 2 * timeout_cycles);
  for (int w = 0; w < RECORD_BYTES / 4; w++)
    if (peek(cpl_base + 4 * w) != u_mem.refused_words[cpl_base+4*w])
      fail($sformatf(
           "rewritten record word %0d is 0x%08h, the refused one was 0x%08h",
           w,
           peek(
               cpl_base + 4 * w
           ),
           u_mem.refused_words[cpl_base+4*w]
           ));
  expect_record(0, desc.tag, RECORD_DONE, 32'h0, 64'h0, "rewritten record");
  expect_record(1, second.tag, RECORD_DONE, 32'h0, 64'h0, "command after FATAL_CLEAR");
  compare_words(expected, "output of the command after FATAL_CLEAR");
  finish_case();
endtask
