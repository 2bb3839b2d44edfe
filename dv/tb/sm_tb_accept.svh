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
  if (u_mem.ar_cmd_count != 1)
    fail($sformatf("enable_clear: %0d descriptor fetches with ENABLE clear", u_mem.ar_cmd_count));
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

// Every register of the map at its reset value, the rings empty and no set valid
task expect_reset_state(string what);
  reg_step_t steps[$];
  int unsigned zero_regs[$];
  bit [31:0] build;
  if (irq !== 1'b0) fail({what, ": irq high after reset"});
  build = 32'(BUTTERFLIES) | 32'(LOGN_MAX) << 8 | 32'(L_MAX) << 12 | 32'(AXI_DATA_W / 8) << 16;
  steps.push_back(step_expect(REG_ID, EXPECTED_ID));
  steps.push_back(step_expect(REG_BUILD, build, 32'h00FF_FFFF));
  zero_regs = '{
      REG_CTRL,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_ERR_INFO,
      REG_ERR_ADDR_LO,
      REG_ERR_ADDR_HI,
      REG_CMD_BASE_LO,
      REG_CMD_BASE_HI,
      REG_CMD_LOG2SIZE,
      REG_CMD_TAIL,
      REG_CMD_HEAD,
      REG_CPL_BASE_LO,
      REG_CPL_BASE_HI,
      REG_CPL_LOG2SIZE,
      REG_CPL_HEAD,
      REG_CPL_TAIL,
      REG_WS_BASE_LO,
      REG_WS_BASE_HI
  };
  foreach (zero_regs[i]) steps.push_back(step_expect(zero_regs[i], 32'h0));
  for (int unsigned s = 0; s < 8; s++)
    for (int unsigned w = 0; w < 8; w++)
      steps.push_back(step_expect(REG_SET + SET_STRIDE * s + 4 * w, 32'h0));
  reg_script(steps, what);
endtask

// A reset while the ring is halted (+stop=halted) or fatal (+stop=fatal),
// with a second command queued behind the stop. The first access after the
// reset is presented in the first cycle with rst_n high, every register
// reads its reset value and nothing is fetched. The host then sets the
// engine up again, and the case's first command runs bit-exact from ring
// entry 0.
task test_reset_while_stopped();
  reg_step_t steps[$];
  desc_t desc;
  desc_t first;
  set_t set;
  check_word_t expected[$];
  string stop;
  bit [31:0] status;
  int unsigned spare;
  longint unsigned start;
  need_case();
  if (!$value$plusargs("stop=%s", stop)) stop = "halted";
  reg_override[REG_CMD_LOG2SIZE] = 2;
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  first = desc;
  first.tag = desc.tag ^ 32'h0010_0000;

  if (stop == "halted") begin
    // a command on an empty set halts the ring
    spare = 8;
    for (int unsigned s = 0; s < 8; s++)
      if (spare == 8 && shadow_value(REG_SET + SET_STRIDE * s) == 0) spare = s;
    if (spare == 8) fail("reset_while_stopped: every parameter set is in use");
    first.op[10:8] = spare[2:0];
  end else if (stop == "fatal") begin
    u_mem.err_wr_enable = 1'b1;
    u_mem.err_wr_window.lo = cpl_base;
    u_mem.err_wr_window.hi = cpl_base + RECORD_BYTES;
    u_mem.err_wr_matches = 0;
    u_mem.err_after = 1;
  end else begin
    fail({"reset_while_stopped: unknown +stop=", stop});
  end
  write_desc(0, first);
  write_desc(1, desc);
  u_mem.clear_counters();
  submit(2);

  start = cycle;
  forever begin
    reg_read(REG_STATUS, status);
    if (stop == "halted" && status[2]) break;
    if (stop == "fatal" && status[3]) break;
    if (cycle - start > timeout_cycles) fail({"reset_while_stopped: ring not ", stop});
    repeat (64) @(posedge clk);
  end
  if (stop == "halted") begin
    expect_record(0, first.tag, RECORD_BAD_PARAM, 32'h0, 64'h0, "command on an empty set");
    steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_HALTED, 32'hF));
    steps.push_back(step_expect(REG_CMD_HEAD, 32'h1));
  end else begin
    steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_FATAL, 32'hF));
    steps.push_back(step_expect(REG_CMD_HEAD, 32'h0));
  end
  steps.push_back(step_expect(REG_CMD_TAIL, 32'h2));
  reg_script(steps, {"ring ", stop, " before reset"});
  repeat ($urandom_range(300, 1)) @(posedge clk);

  // reset with the engine stopped
  reset_and_first_access({"reset while ", stop});
  u_mem.err_wr_enable = 1'b0;
  u_mem.clear_counters();
  expect_no_fetch(2000, 0, {"after a reset while ", stop});

  // set up again and run the case's first command from entry 0
  program_case();
  desc.tag = desc.tag ^ 32'h0020_0000;
  write_desc(0, desc);
  u_mem.fill(cpl_base, RECORD_BYTES / 4, 32'hA5A5_A5A5);
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
  expected_tags.push_back(desc.tag);
  submit(1);
  wait_records(1, timeout_cycles);
  expect_record(0, desc.tag, RECORD_DONE, 32'h0, 64'h0, {"first command after a reset while ", stop});
  compare_words(expected, {"output after a reset while ", stop});
  finish_case();
endtask

// A write and a read presented to the register slave in the same cycle, the
// read first on the register being written and then on another one. A read
// of the written register returns the new value exactly when its AR handshake
// comes in the cycle of the write's B handshake or later, and the old value
// otherwise. Both must complete with OKAY and the written value must stick.
// The BFM gives the AW, W and AR cycles, and the AR and B handshakes are also
// taken from the ports, in tb cycles, to place the read against the response.
task test_axil_write_read_same_cycle();
  reg_step_t steps[$];
  int unsigned addrs[$];
  bit [31:0] masks[$];
  int unsigned old_count;
  int unsigned new_count;
  int unsigned same_cycle;
  int unsigned after_response;
  setup_plain_engine();
  steps.push_back(step_write(REG_CTRL, 32'h0));
  reg_script(steps, "engine disabled");
  // writable registers and the bits each keeps
  addrs = '{
      REG_IRQ_ENABLE,
      REG_CMD_BASE_LO,
      REG_CMD_BASE_HI,
      REG_CPL_HEAD,
      REG_WS_BASE_LO,
      REG_SET + 2 * SET_STRIDE + 4,
      REG_SET + 6 * SET_STRIDE + 8,
      REG_PRIME + 9 * PRIME_STRIDE + 8,
      REG_CONST + 4 * 77,
      REG_CONST + 4 * 8190,
      REG_CTRL
  };
  masks = '{
      32'h7,
      32'hFFFF_FFC0,
      32'h0000_00FF,
      32'h0000_000F,
      32'hFFFF_F000,
      32'h0003_FFFF,
      32'h001F_1F1F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0000
  };
  old_count = 0;
  new_count = 0;
  same_cycle = 0;
  after_response = 0;
  for (int round = 0; round < 8; round++) begin
    foreach (addrs[i]) begin
      bit [31:0] previous;
      bit [31:0] value;
      bit [31:0] data;
      bit [31:0] expected;
      bit [ 1:0] write_resp;
      bit [ 1:0] read_resp;
      int unsigned aw_cycle;
      int unsigned w_cycle;
      int unsigned ar_cycle;
      int unsigned other;
      longint unsigned ar_at;
      longint unsigned b_at;
      bit ar_seen;
      bit b_seen;
      bit pair_done;
      reg_read(addrs[i], previous);
      value = $urandom & masks[i];
      // the same register, then a different one
      for (int pass = 0; pass < 2; pass++) begin
        other = pass == 0 ? addrs[i] : addrs[(i+1+$urandom_range(addrs.size()-2))%addrs.size()];
        if (pass == 1) begin
          reg_read(addrs[i], previous);
          reg_read(other, data);
          value = $urandom & masks[i];
          previous = data;
        end
        repeat ($urandom_range(3, 0)) @(posedge clk);
        ar_seen = 1'b0;
        b_seen = 1'b0;
        pair_done = 1'b0;
        fork
          begin
            u_axil.write_and_read(addrs[i][15:0], value, other[15:0], data, write_resp, read_resp,
                                  aw_cycle, w_cycle, ar_cycle);
            pair_done = 1'b1;
          end
          while (!pair_done) begin
            @(posedge clk);
            if (s_axil_arvalid && s_axil_arready) begin
              ar_seen = 1'b1;
              ar_at = cycle;
            end
            if (s_axil_bvalid && s_axil_bready) begin
              b_seen = 1'b1;
              b_at = cycle;
            end
          end
        join
        if (u_axil.error_count != 0) fail({"axil: ", u_axil.first_error});
        if (write_resp != RESP_OKAY || read_resp != RESP_OKAY)
          fail($sformatf("write 0x%04h with read 0x%04h: responses %0d and %0d", addrs[i], other,
                         write_resp, read_resp));
        if (!ar_seen || !b_seen)
          fail($sformatf("write 0x%04h with read 0x%04h: AR or B handshake not seen at the ports",
                         addrs[i], other));
        if (aw_cycle == ar_cycle && w_cycle == ar_cycle) same_cycle++;
        shadow[addrs[i]] = value;
        if (pass == 0) begin
          expected = ar_at >= b_at ? value : previous;
          if (data == previous) old_count++;
          else if (data == value) new_count++;
          if (ar_at >= b_at) after_response++;
          if (data != expected)
            fail($sformatf(
                 "read of 0x%04h with AR in cycle %0d (AW %0d, W %0d) and B %0d cycles after AR returned 0x%08h, old 0x%08h, new 0x%08h",
                 addrs[i],
                 ar_cycle,
                 aw_cycle,
                 w_cycle,
                 longint'(b_at - ar_at),
                 data,
                 previous,
                 value
                 ));
        end else if (data != previous) begin
          fail($sformatf("read of 0x%04h during a write of 0x%04h returned 0x%08h, expected 0x%08h",
                         other, addrs[i], data, previous));
        end
        steps.push_back(step_expect(addrs[i], value));
        reg_script(steps, "value written in the same cycle as a read");
      end
    end
  end
  $display("[%0t] TB write_read_same_cycle: read of the written register gave the old value %0d and the new %0d times, %0d pairs taken in one cycle, %0d reads taken with or after the write response",
           $time, old_count, new_count, same_cycle, after_response);
  steps.push_back(step_expect(REG_STATUS, 32'h0, 32'hF));
  reg_script(steps, "idle after the accesses");
  if (u_mem.ar_count != 0 || u_mem.aw_count != 0) fail("memory traffic without a command");
endtask

// One record completion against a write of one to its IRQ_STATUS bit. The
// record's write response is held in the memory and the register write's
// response waits with BREADY low. The first is let go after sample 9 of the
// loop below, the second after sample clear_at - 1. Samples irq each cycle
// with only the bit enabled.
// Returns the cycle of the register write handshake, the first cycle irq was
// high (-1 if never) and the bit read afterwards.
task w1c_race(bit [31:0] bit_mask, int unsigned clear_at, output int handshake,
              output int rise, output bit final_bit, output bit irq_at_handshake,
              output bit irq_after_handshake);
  reg_step_t steps[$];
  desc_t desc;
  bit [31:0] value;
  bit samples[$];
  longint unsigned start;
  steps.push_back(step_write(REG_IRQ_STATUS, 32'h7));
  steps.push_back(step_write(REG_IRQ_ENABLE, bit_mask));
  reg_script(steps, "w1c_race setup");
  desc = plain_desc(32'h0000_0100, 32'hB000_0000 + records_seen);
  write_desc(cmd_tail, desc);
  expected_tags.push_back(desc.tag);
  u_mem.bdelay_enable = 1'b1;
  u_mem.bdelay_window = u_mem.cpl_ring;
  u_mem.bdelay_cycles = 1000000;
  u_mem.clear_counters();
  submit((cmd_tail + 1) & (cmd_size - 1));
  if (records_seen != 0) begin
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    halt_seen = 1'b0;
  end

  // the record is written and its response held
  start = cycle;
  while (u_mem.b_q.size() == 0 || u_mem.aw_cpl_count == 0) begin
    @(posedge clk);
    if (cycle - start > 100000) fail("w1c_race: no record write");
  end
  repeat (20) @(posedge clk);
  if (irq !== 1'b0) fail("w1c_race: irq high before the record's write response");

  // the register write waits for its response
  u_axil.ready_delay_max = 0;
  u_axil.hold_b = 1'b1;
  fork
    u_axil.write(16'(REG_IRQ_STATUS), bit_mask, RESP_OKAY);
  join_none
  start = cycle;
  while (!(u_axil.addr_done && u_axil.data_done && s_axil_bvalid)) begin
    @(posedge clk);
    if (cycle - start > 1000) fail("w1c_race: no write response to hold");
  end

  // let both go, sampling every cycle
  handshake = -1;
  rise = -1;
  for (int c = 0; c < 320; c++) begin
    @(posedge clk);
    samples.push_back(irq);
    if (irq === 1'b1 && rise < 0) rise = c;
    if (s_axil_bvalid && s_axil_bready) handshake = c;
    if (c + 1 == int'(clear_at)) u_axil.hold_b = 1'b0;
    if (c + 1 == 10) begin
      u_mem.release_responses(u_mem.cpl_ring);
      u_mem.bdelay_enable = 1'b0;
    end
  end
  while (u_axil.busy) @(posedge clk);
  if (u_axil.error_count != 0) fail({"axil: ", u_axil.first_error});
  if (handshake < 0) fail("w1c_race: the register write got no response");
  irq_at_handshake = samples[handshake];
  irq_after_handshake = samples[handshake+1];
  reg_read(REG_IRQ_STATUS, value);
  final_bit = (value & bit_mask) != 0;
  reg_read(REG_CPL_TAIL, value);
  if (value != ((cpl_seen + 1) & (cpl_size - 1))) fail("w1c_race: CPL_TAIL did not advance");
  inspect_record(cpl_seen);
  records_seen++;
  cpl_seen = value;
  reg_write(REG_CPL_HEAD, cpl_seen);
  halt_seen = 1'b0;
endtask

// A status bit set by the block in the same cycle as the host's write of one
// to it stays set. Each record completion sets IRQ_STATUS.RECORD and, for a
// record that is not DONE, IRQ_STATUS.HALT. The write of one to the bit is
// moved across the cycle of the set, one cycle at a time. irq shows the bit,
// because only that bit is enabled and irq is high while IRQ_STATUS &
// IRQ_ENABLE is not zero.
task test_w1c_same_cycle();
  bit [31:0] bit_masks[2];
  int handshake;
  int rise;
  int rise_calibrated;
  int delay;
  bit final_bit;
  bit irq_at;
  bit irq_after;
  int unsigned coincident;
  setup_plain_engine();
  u_mem.stall_pct = 0;
  auto_consume = 1'b0;
  bit_masks = '{IRQ_RECORD, IRQ_HALT};
  coincident = 0;
  foreach (bit_masks[b]) begin
    // late clear: the set is seen first, then the clear one cycle after the handshake
    w1c_race(bit_masks[b], 200, handshake, rise, final_bit, irq_at, irq_after);
    if (rise < 0) fail($sformatf("IRQ_STATUS 0x%0h never set by a record", bit_masks[b]));
    if (!irq_at || irq_after || final_bit)
      fail($sformatf(
           "IRQ_STATUS 0x%0h, clear alone: irq %0b at the handshake, %0b the cycle after, bit %0b at the end",
           bit_masks[b],
           irq_at,
           irq_after,
           final_bit
           ));
    rise_calibrated = rise;
    delay = handshake - 199;
    $display("[%0t] TB w1c 0x%0h: set seen %0d cycles after the response release, BREADY handshake %0d cycles after its release",
             $time, bit_masks[b], rise - 10, delay);

    // handshake from four cycles before the set to three after
    for (int offset = -4; offset <= 3; offset++) begin
      int clear_at;
      clear_at = rise_calibrated + offset - delay;
      if (clear_at < 1) continue;
      w1c_race(bit_masks[b], clear_at, handshake, rise, final_bit, irq_at, irq_after);
      $display("[%0t] TB w1c 0x%0h: handshake %0d, set seen %0d, bit %0b at the end", $time,
               bit_masks[b], handshake, rise, final_bit);
      if (rise < 0 && !final_bit)
        fail($sformatf(
             "IRQ_STATUS 0x%0h lost: a record was written but the bit was never seen and reads clear (write of one handshake at %0d)",
             bit_masks[b],
             handshake
             ));
      if (irq_at && final_bit)
        fail($sformatf("IRQ_STATUS 0x%0h set before the write of one and still set after it",
                       bit_masks[b]));
      if (!irq_at && !final_bit)
        fail($sformatf(
             "IRQ_STATUS 0x%0h set at %0d, in or after the cycle the write of one at %0d took effect, and cleared",
             bit_masks[b],
             rise,
             handshake
             ));
      if (rise == handshake + 1) coincident++;
    end
  end
  $display("[%0t] TB w1c_same_cycle: %0d sets in the cycle the write of one took effect", $time,
           coincident);
  if (coincident < 2) fail("w1c_same_cycle: a set never met the write of one in its cycle");
  reg_write(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
  auto_consume = 1'b1;
  finish_case();
endtask

// A read error and a write error taken in the same cycle, as the first
// errors of a command: ERR_INFO, ERR_ADDR and the record must name the read.
// The memory holds the first failing write response and the first failing
// read beat after arming, then sends both in one cycle. The write error is
// DECERR and the read error SLVERR, so the two cannot be confused. The same
// command then runs again bit-exact.
task test_rw_error_same_cycle();
  reg_step_t steps[$];
  desc_t desc;
  set_t set;
  check_word_t expected[$];
  window_t everything;
  bit [31:0] info;
  int unsigned arm_after;
  longint unsigned start;
  longint unsigned read_addr;
  need_case();
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  everything.lo = 0;
  everything.hi = ADDR_MASK + 1;
  u_mem.err_resp = RESP_SLVERR;
  u_mem.err_wr_resp = RESP_DECERR;
  u_mem.err_after = 1;
  u_mem.err_hold = 1'b1;
  u_mem.clear_counters();
  u_mem.watch_output(desc.addr_out, out_bytes(desc, set), expected);
  expected_tags.push_back(desc.tag);
  submit(1);

  // arm in mid-command: first a write, then a read
  if (!$value$plusargs("arm_after=%d", arm_after)) arm_after = $urandom_range(60, 2);
  start = cycle;
  while (u_mem.aw_count < arm_after) begin
    @(posedge clk);
    if (cycle - start > timeout_cycles) fail("rw_error_same_cycle: too few writes");
  end
  u_mem.err_wr_window = everything;
  u_mem.err_wr_matches = 0;
  u_mem.err_wr_enable = 1'b1;
  while (u_mem.err_wr_matches == 0) begin
    @(posedge clk);
    if (cycle - start > timeout_cycles) fail("rw_error_same_cycle: no write after arming");
  end
  u_mem.err_wr_enable = 1'b0;
  u_mem.err_rd_window = everything;
  u_mem.err_rd_matches = 0;
  u_mem.err_rd_enable = 1'b1;
  while (u_mem.err_rd_matches == 0) begin
    @(posedge clk);
    if (cycle - start > timeout_cycles) fail("rw_error_same_cycle: no read after the failing write");
  end
  u_mem.err_rd_enable = 1'b0;
  u_mem.err_pair = 1'b1;
  while (u_mem.err_pair) begin
    @(posedge clk);
    if (cycle - start > timeout_cycles) fail("rw_error_same_cycle: errors never sent together");
  end
  wait_records(1, timeout_cycles);

  if (u_mem.error_events.size() < 2) fail("rw_error_same_cycle: fewer than two error responses");
  if (u_mem.error_events[0].cycle != u_mem.error_events[1].cycle ||
      u_mem.error_events[0].write == u_mem.error_events[1].write)
    fail($sformatf(
         "rw_error_same_cycle: first errors taken apart, %s at %0d and %s at %0d",
         u_mem.error_events[0].write ? "write" : "read",
         u_mem.error_events[0].cycle,
         u_mem.error_events[1].write ? "write" : "read",
         u_mem.error_events[1].cycle
         ));
  read_addr = u_mem.error_events[0].write ? u_mem.error_events[1].addr :
      u_mem.error_events[0].addr;
  $display("[%0t] TB read error at 0x%010h and write error in cycle %0d", $time, read_addr,
           u_mem.error_events[0].cycle);
  info = err_info_word(1'b0, RESP_SLVERR);
  expect_record(0, desc.tag, RECORD_AXI_ERROR, info, read_addr,
                "read and write error in one cycle");
  push_err_regs(steps, info, read_addr);
  steps.push_back(step_expect(REG_STATUS, STATUS_HALTED, 32'hF));
  reg_script(steps, "after a read and a write error in one cycle");

  // the same command again, now without errors
  u_mem.end_watch();
  u_mem.err_hold = 1'b0;
  if (cmd_size < 2) fail("command ring too small to repeat the command");
  desc.tag = desc.tag ^ 32'h8000_0000;
  write_desc(1, desc);
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'h5A5A_5A5A);
  expected_tags.push_back(desc.tag);
  resume();
  submit(2);
  wait_records(2, timeout_cycles);
  expect_record(1, desc.tag, RECORD_DONE, 32'h0, 64'h0, "command after the errors");
  compare_words(expected, "output after a read and a write error in one cycle");
  finish_case();
endtask

// A 4,096-entry command ring and completion ring, each wrapped once. Most
// entries carry a bad opcode, which costs a fetch, a record and a RESUME,
// but computing commands sit at both ends of the ring, in the middle and
// across the wrap, where four run back to back from entry 4,094 to entry 1.
// Each computing run is checked bit-exact. The size fields are written
// above 12, which acts as 12.
task test_ring4096();
  reg_step_t steps[$];
  desc_t desc;
  desc_t bad;
  set_t set;
  check_word_t expected[$];
  longint unsigned cmd_ring;
  longint unsigned cpl_ring;
  window_t window;
  int unsigned total;
  int unsigned index;
  int unsigned computed;
  bit computing[int unsigned];
  int unsigned computing_entries[$];
  need_case();
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);

  // both rings move to fresh places above 4 GiB
  cmd_ring = 64'h31_2340_0000;
  cpl_ring = 64'h8A_0F00_0000 - 64'h2_0000;
  steps.push_back(step_write(REG_CTRL, 32'h0));
  steps.push_back(step_write(REG_CMD_BASE_LO, cmd_ring[31:0]));
  steps.push_back(step_write(REG_CMD_BASE_HI, cmd_ring[63:32]));
  steps.push_back(step_write(REG_CMD_LOG2SIZE, 32'($urandom_range(15, 12))));
  steps.push_back(step_write(REG_CPL_BASE_LO, cpl_ring[31:0]));
  steps.push_back(step_write(REG_CPL_BASE_HI, cpl_ring[63:32]));
  steps.push_back(step_write(REG_CPL_LOG2SIZE, 32'($urandom_range(15, 12))));
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE));
  reg_script(steps, "4,096-entry rings");
  rings_from_shadow();
  if (cmd_size != 4096 || cpl_size != 4096) fail("ring4096: rings are not 4,096 entries");
  window.lo = cpl_ring;
  window.hi = cpl_ring + 4096 * RECORD_BYTES;
  u_mem.wr_windows.push_back(window);

  total = 4096 + 2;
  computing_entries = '{0, 1, 2047, 2048, 4094, 4095, 4096, 4097};
  foreach (computing_entries[i]) computing[computing_entries[i]] = 1'b1;
  bad = desc;
  bad.op[7:0] = 8'h0;
  index = 0;
  computed = 0;
  while (index < total) begin
    int unsigned count;
    count = 1;
    if (computing.exists(index))
      while (index + count < total && computing.exists(index + count)) count++;
    for (int unsigned i = index; i < index + count; i++) begin
      desc_t entry;
      entry = computing.exists(index) ? desc : bad;
      entry.tag = 32'hD000_0000 + i;
      write_desc(i % 4096, entry);
      expected_tags.push_back(entry.tag);
    end
    if (computing.exists(index)) u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
    submit((index + count) % 4096);
    if (index != 0 && !computing.exists(index - 1)) resume();
    wait_records(index + count, timeout_cycles * count);
    if (computing.exists(index)) begin
      for (int unsigned i = index; i < index + count; i++)
        expect_record(i % 4096, 32'hD000_0000 + i, RECORD_DONE, 32'h0, 64'h0, "ring4096");
      compare_words(expected, $sformatf("ring4096 output of entries %0d to %0d", index % 4096,
                                        (index + count - 1) % 4096));
      computed += count;
    end else begin
      expect_record(index % 4096, 32'hD000_0000 + index, RECORD_BAD_PARAM, 32'h0, 64'h0,
                    "ring4096");
    end
    index += count;
  end
  if (!computing.exists(total - 1)) resume();
  steps.push_back(step_expect(REG_CMD_HEAD, total % 4096));
  steps.push_back(step_expect(REG_CPL_TAIL, total % 4096));
  reg_script(steps, "after the wrap");
  finish_case();
  $display("[%0t] TB ring4096: %0d entries, %0d computing", $time, total, computed);
endtask

// Region of the first command that the error window covers
task error_window(string target, desc_t desc, set_t set, output window_t window);
  longint unsigned lb;
  longint unsigned ws_base;
  lb = limb_bytes(set);
  ws_base = {32'(shadow_value(REG_WS_BASE_HI)), 32'(shadow_value(REG_WS_BASE_LO))} & ADDR_MASK;
  if (target == "key") begin
    if (!uses_key(desc)) fail("the first command of the case reads no key");
    window.lo = desc.addr_key;
    window.hi = desc.addr_key + key_bytes(set);
  end else if (target == "a") begin
    window.lo = desc.addr_a;
    window.hi = desc.addr_a + 2 * set.l * lb;
  end else if (target == "out") begin
    window.lo = desc.addr_out;
    window.hi = desc.addr_out + out_bytes(desc, set);
  end else if (target == "out_first") begin
    window.lo = desc.addr_out;
    window.hi = desc.addr_out + 1;
  end else begin
    window.lo = ws_base;
    window.hi = ws_base + ws_limbs(set) * lb;
  end
endtask

// burst counts of one window
bit window_watch;
bit window_writes;
window_t window_counted;
int unsigned window_bursts;

// Counts the read (or write) bursts that the block issues into
// window_counted while window_watch is set.
task count_window_bursts();
  while (window_watch) begin
    @(posedge clk);
    if (!window_writes && m_axi_arvalid && m_axi_arready &&
        overlaps(longint'(m_axi_araddr), 1, window_counted))
      window_bursts++;
    if (window_writes && m_axi_awvalid && m_axi_awready &&
        overlaps(longint'(m_axi_awaddr), 1, window_counted))
      window_bursts++;
  end
endtask

function longint unsigned full_burst_bytes();
  return 64'd16 * (AXI_DATA_W / 8);
endfunction

// CTRL with ENABLE and, at random, RESUME and FATAL_CLEAR
function bit [31:0] ctrl_noise();
  return CTRL_ENABLE | ($urandom_range(1) ? CTRL_RESUME : 0) |
      ($urandom_range(1) ? CTRL_FATAL_CLEAR : 0);
endfunction

// The first command fails on a burst of one region (+target=key, a, out or
// ws, +write for writes), with a copy queued behind it. RESUME and
// FATAL_CLEAR are written at random times while it runs, also while its
// AXI_ERROR record waits for its write response, and must be ignored, so the
// ring still halts. The memory checks the bursts after the error. While halted,
// writes to ERR_INFO and ERR_ADDR and a FATAL_CLEAR change nothing. The error
// registers keep the error through RESUME and are cleared by the next
// descriptor fetch, and the copy runs bit-exact.
// +target=out_first fails only the write response of the output burst at
// ADDR_OUT, and the memory takes that address only once its data beats are in.
// The error then comes back while the bursts behind it are still queued.
// With +key_percent=P the key read that fails is the one after P % of the
// key's full bursts, so that the error can land in the middle of the key
// fetch instead of in its first limb. The log line gives the failing burst's
// place and the bursts that the clean copy reads in the same window.
task test_error_rules();
  reg_step_t steps[$];
  desc_t desc;
  desc_t second;
  set_t set;
  window_t window;
  check_word_t expected[$];
  string target;
  bit write;
  bit [31:0] info;
  bit [31:0] status;
  longint unsigned err_addr;
  longint unsigned start;
  int unsigned noise;
  int unsigned key_percent;
  int unsigned failed_bursts;
  string channel;
  need_case();
  if (!$value$plusargs("target=%s", target)) target = "key";
  write = $test$plusargs("write") != 0;
  if (target == "out_first" && !write) fail("error_rules: +target=out_first needs +write");
  reg_override[REG_CMD_LOG2SIZE] = 2;
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  error_window(target, desc, set, window);
  if ($value$plusargs("key_percent=%d", key_percent)) begin
    if (target != "key" || write) fail("error_rules: +key_percent needs +target=key and reads");
    u_mem.err_after = int'((window.hi - window.lo) / full_burst_bytes() * key_percent / 100);
    if (u_mem.err_after == 0) u_mem.err_after = 1;
  end
  window_counted = window;
  window_writes = write;
  window_bursts = 0;
  window_watch = 1'b1;
  fork
    count_window_bursts();
  join_none
  u_mem.watch_output(desc.addr_out, out_bytes(desc, set), expected);
  if (write) begin
    u_mem.err_wr_enable  = 1'b1;
    u_mem.err_wr_window  = window;
    u_mem.err_wr_matches = 0;
  end else begin
    u_mem.err_rd_enable  = 1'b1;
    u_mem.err_rd_window  = window;
    u_mem.err_rd_matches = 0;
  end
  second = desc;
  second.tag = desc.tag ^ 32'h0800_0000;
  write_desc(0, desc);
  write_desc(1, second);
  u_mem.bdelay_enable = 1'b1;
  u_mem.bdelay_window = u_mem.cpl_ring;
  u_mem.bdelay_cycles = 1000000;
  if (target == "out_first") begin
    u_mem.aw_hold_enable = 1'b1;
    u_mem.aw_hold_window = window;
  end
  u_mem.clear_counters();
  expected_tags.push_back(desc.tag);
  submit(2);

  // RESUME and FATAL_CLEAR while the failing command runs
  noise = 0;
  start = cycle;
  while (u_mem.aw_cpl_count == 0 || u_mem.b_q.size() == 0) begin
    reg_write(REG_CTRL, ctrl_noise());
    reg_read(REG_STATUS, status);
    if (status[3:2] != 0) fail($sformatf("STATUS 0x%08h before the record", status));
    noise++;
    repeat ($urandom_range(3000, 1)) @(posedge clk);
    if (cycle - start > timeout_cycles) fail("error_rules: no record");
  end
  repeat ($urandom_range(6, 1)) begin
    reg_write(REG_CTRL, ctrl_noise());
    noise++;
  end
  shadow[REG_CTRL] = CTRL_ENABLE;
  $display("[%0t] TB error_rules: %0d writes of RESUME or FATAL_CLEAR before the halt", $time,
           noise);
  u_mem.release_responses(u_mem.cpl_ring);
  u_mem.bdelay_enable = 1'b0;
  wait_records(1, timeout_cycles);
  if (u_mem.error_events.size() == 0) fail("no burst of the error window got an error response");
  info = err_info_word(u_mem.error_events[0].write, u_mem.error_events[0].write ? u_mem.err_wr_resp :
                       u_mem.err_resp);
  err_addr = u_mem.error_events[0].addr;
  if (target == "out_first" && (!u_mem.error_events[0].write || err_addr != desc.addr_out))
    fail($sformatf("error_rules: first error at 0x%010h, not on the write response at ADDR_OUT",
                   err_addr));
  expect_record(0, desc.tag, RECORD_AXI_ERROR, info, err_addr, "error_rules record");
  u_mem.err_rd_enable = 1'b0;
  u_mem.err_wr_enable = 1'b0;
  u_mem.aw_hold_enable = 1'b0;
  u_mem.end_watch();
  failed_bursts = window_bursts;
  push_err_regs(steps, info, err_addr);
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_HALTED, 32'hF));
  reg_script(steps, "halted although RESUME was written while the command ran");
  expect_no_fetch(4000, 1, "halted after RESUME written while running");

  // no register write changes the error registers, FATAL_CLEAR does not leave the halt
  steps.push_back(step_write(REG_ERR_INFO, ~info));
  steps.push_back(step_write(REG_ERR_ADDR_LO, ~err_addr[31:0]));
  steps.push_back(step_write(REG_ERR_ADDR_HI, ~err_addr[63:32]));
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE | CTRL_FATAL_CLEAR));
  push_err_regs(steps, info, err_addr);
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_HALTED, 32'hF));
  reg_script(steps, "register writes while halted");
  expect_no_fetch(2000, 1, "FATAL_CLEAR while halted");

  // RESUME keeps them until the next fetch clears them
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'h5A5A_5A5A);
  u_mem.clear_counters();
  expected_tags.push_back(second.tag);
  steps.push_back(step_write(REG_IRQ_STATUS, IRQ_HALT));
  steps.push_back(step_write(REG_CTRL, 32'h0));
  steps.push_back(step_write(REG_CTRL, CTRL_RESUME));
  push_err_regs(steps, info, err_addr);
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE, 32'hF));
  reg_script(steps, "RESUME with ENABLE clear");
  halt_seen = 1'b0;
  expect_no_fetch(2000, 1, "RESUME with ENABLE clear");
  window_bursts = 0;
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE));
  reg_script(steps, "ENABLE");
  wait_fetches(1, "error_rules after RESUME");
  push_err_regs(steps, 32'h0, 64'h0);
  reg_script(steps, "error registers once the next fetch started");
  wait_records(2, timeout_cycles);
  window_watch = 1'b0;
  expect_record(1, second.tag, RECORD_DONE, 32'h0, 64'h0, "command after RESUME");
  compare_words(expected, "output after the error rules");
  push_err_regs(steps, 32'h0, 64'h0);
  reg_script(steps, "error registers after a clean command");
  if (write) channel = "write";
  else channel = "read";
  $display("[%0t] TB error_rules: error on %s burst %0d of the %s window at 0x%010h, %0d bursts there before the abort, %0d in the clean copy",
           $time, channel, u_mem.err_after, target, err_addr, failed_bursts, window_bursts);
  if (target == "key") begin
    longint unsigned limb;
    int unsigned per_digit;
    limb = (err_addr - window.lo) / limb_bytes(set);
    per_digit = set.l + set.alpha;
    $display("[%0t] TB error_rules: failing key limb %0d, digit %0d of %0d, polynomial %0d, limb %0d of %0d",
             $time, limb, limb / (2 * per_digit), set.dnum, (limb / per_digit) % 2,
             limb % per_digit, per_digit);
  end
  finish_case();
endtask

// A completion record write fails, with a copy of the command queued.
// RESUME is ignored while FATAL is set. FATAL_CLEAR with the fault still
// there fails again and leaves ERR_INFO and ERR_ADDR as they were. Once the
// fault is gone, FATAL_CLEAR with ENABLE clear writes the record again and
// fetches nothing, and setting ENABLE runs the copy bit-exact.
task test_fatal_rules();
  reg_step_t steps[$];
  desc_t desc;
  desc_t second;
  set_t set;
  check_word_t expected[$];
  bit [31:0] info;
  bit [31:0] status;
  longint unsigned start;
  int unsigned attempts;
  int unsigned failures;
  need_case();
  reg_override[REG_CMD_LOG2SIZE] = 2;
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  second = desc;
  second.tag = desc.tag ^ 32'h0400_0000;
  write_desc(0, desc);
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
    if (cycle - start > timeout_cycles) fail("fatal_rules: STATUS.FATAL not set");
    repeat (64) @(posedge clk);
  end
  info = err_info_word(1'b1, u_mem.err_wr_resp);
  push_err_regs(steps, info, cpl_base);
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_FATAL, 32'hF));
  // RESUME does not clear FATAL
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE | CTRL_RESUME));
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_FATAL, 32'hF));
  steps.push_back(step_expect(REG_CMD_HEAD, 32'h0));
  steps.push_back(step_expect(REG_CPL_TAIL, 32'h0));
  reg_script(steps, "RESUME while fatal");
  expect_no_fetch(3000, 0, "RESUME while fatal");

  // FATAL_CLEAR with the fault still there
  attempts = u_mem.aw_cpl_count;
  failures = u_mem.error_events.size();
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE | CTRL_FATAL_CLEAR));
  reg_script(steps, "FATAL_CLEAR with the fault left");
  start = cycle;
  while (u_mem.aw_cpl_count == attempts || u_mem.error_events.size() == failures) begin
    @(posedge clk);
    if (cycle - start > 100000) fail("fatal_rules: FATAL_CLEAR got no failed record write");
  end
  if (!u_mem.error_events[failures].write || u_mem.error_events[failures].addr != cpl_base)
    fail($sformatf("fatal_rules: second error at 0x%010h is not the record write",
                   u_mem.error_events[failures].addr));
  repeat (2000) @(posedge clk);
  push_err_regs(steps, info, cpl_base);
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_FATAL, 32'hF));
  steps.push_back(step_expect(REG_CPL_TAIL, 32'h0));
  reg_script(steps, "record write failed again");

  // fault gone, FATAL_CLEAR with ENABLE clear
  u_mem.err_wr_enable = 1'b0;
  u_mem.fill(cpl_base, RECORD_BYTES / 4, 32'hA5A5_A5A5);
  u_mem.clear_counters();
  expected_tags.push_back(desc.tag);
  steps.push_back(step_write(REG_IRQ_STATUS, IRQ_FATAL));
  steps.push_back(step_write(REG_CTRL, CTRL_FATAL_CLEAR));
  reg_script(steps, "FATAL_CLEAR with ENABLE clear");
  wait_records(1, 100000);
  expect_record(0, desc.tag, RECORD_DONE, 32'h0, 64'h0, "record written by FATAL_CLEAR");
  compare_words(expected, "output of the command whose record failed twice");
  expect_no_fetch(3000, 1, "ENABLE clear after FATAL_CLEAR");

  // ENABLE runs the copy, and its fetch clears the error registers
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
  expected_tags.push_back(second.tag);
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE));
  reg_script(steps, "ENABLE");
  wait_records(2, timeout_cycles);
  expect_record(1, second.tag, RECORD_DONE, 32'h0, 64'h0, "copy after FATAL_CLEAR");
  compare_words(expected, "output of the copy after FATAL_CLEAR");
  push_err_regs(steps, 32'h0, 64'h0);
  reg_script(steps, "error registers after the copy");
  finish_case();
endtask

// A RESUME (kind "halt") or FATAL_CLEAR (kind "fatal") write against the
// halt or the fatal error of a record. The record's write response is held
// in the memory and the register write's response waits with BREADY low.
// The first is let go after sample 9, the second after sample clear_at - 1.
// irq shows IRQ_STATUS.HALT or .FATAL, which are set with STATUS.HALTED and
// .FATAL. Returns the handshake cycle, the first cycle irq was high and
// whether the write acted: a fetch of the queued command after RESUME, or a
// new record write after FATAL_CLEAR.
task stop_race(string kind, int unsigned clear_at, output int handshake, output int rise,
               output bit acted);
  reg_step_t steps[$];
  desc_t desc;
  bit [31:0] stop_bit;
  bit [31:0] ctrl;
  bit [31:0] status;
  longint unsigned start;
  int unsigned fetches;
  int unsigned record_writes;
  stop_bit = kind == "halt" ? IRQ_HALT : IRQ_FATAL;
  ctrl = kind == "halt" ? CTRL_ENABLE | CTRL_RESUME : CTRL_ENABLE | CTRL_FATAL_CLEAR;
  steps.push_back(step_write(REG_IRQ_STATUS, 32'h7));
  steps.push_back(step_write(REG_IRQ_ENABLE, stop_bit));
  reg_script(steps, "stop_race setup");

  // a bad opcode, and for the halt a second one queued behind it
  desc = plain_desc(32'h0000_0100, 32'hE000_0000 + records_seen);
  write_desc(cmd_tail, desc);
  expected_tags.push_back(desc.tag);
  if (kind == "halt") begin
    desc.tag = desc.tag + 1;
    write_desc((cmd_tail + 1) & (cmd_size - 1), desc);
  end else begin
    u_mem.err_wr_enable = 1'b1;
    u_mem.err_wr_window.lo = cpl_base + longint'(cpl_seen) * RECORD_BYTES;
    u_mem.err_wr_window.hi = u_mem.err_wr_window.lo + RECORD_BYTES;
    u_mem.err_wr_matches = 0;
    u_mem.err_after = 1;
  end
  u_mem.bdelay_enable = 1'b1;
  u_mem.bdelay_window = u_mem.cpl_ring;
  u_mem.bdelay_cycles = 1000000;
  u_mem.clear_counters();
  submit((cmd_tail + (kind == "halt" ? 2 : 1)) & (cmd_size - 1));
  if (halt_seen) begin
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    halt_seen = 1'b0;
  end
  start = cycle;
  while (u_mem.b_q.size() == 0 || u_mem.aw_cpl_count == 0) begin
    @(posedge clk);
    if (cycle - start > 100000) fail("stop_race: no record write");
  end
  repeat (20) @(posedge clk);
  if (irq !== 1'b0) fail("stop_race: irq high before the record's write response");

  u_axil.ready_delay_max = 0;
  u_axil.hold_b = 1'b1;
  fork
    u_axil.write(16'(REG_CTRL), ctrl, RESP_OKAY);
  join_none
  start = cycle;
  while (!(u_axil.addr_done && u_axil.data_done && s_axil_bvalid)) begin
    @(posedge clk);
    if (cycle - start > 1000) fail("stop_race: no write response to hold");
  end
  fetches = u_mem.ar_cmd_count;
  record_writes = u_mem.aw_cpl_count;
  u_mem.err_wr_enable = 1'b0;
  handshake = -1;
  rise = -1;
  for (int c = 0; c < 320; c++) begin
    @(posedge clk);
    if (irq === 1'b1 && rise < 0) rise = c;
    if (s_axil_bvalid && s_axil_bready) handshake = c;
    if (c + 1 == int'(clear_at)) u_axil.hold_b = 1'b0;
    if (c + 1 == 10) begin
      u_mem.release_responses(u_mem.cpl_ring);
      u_mem.bdelay_enable = 1'b0;
    end
  end
  while (u_axil.busy) @(posedge clk);
  if (u_axil.error_count != 0) fail({"axil: ", u_axil.first_error});
  if (handshake < 0) fail("stop_race: the CTRL write got no response");
  if (rise < 0) fail($sformatf("stop_race: IRQ_STATUS 0x%0h never set", stop_bit));
  repeat (3000) @(posedge clk);
  if (kind == "halt") acted = u_mem.ar_cmd_count != fetches;
  else acted = u_mem.aw_cpl_count != record_writes;

  // back to a halted ring with every record seen
  if (kind == "fatal" && !acted) begin
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_FATAL_CLEAR);
  end
  if (kind == "halt") begin
    expected_tags.push_back(desc.tag);
    if (!acted) reg_write(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
  end
  halt_seen = 1'b0;

  // both records of the halt race are in before the host reads them
  start = cycle;
  forever begin
    bit [31:0] tail;
    reg_read(REG_CPL_TAIL, tail);
    if (((tail - cpl_seen) & (cpl_size - 1)) >= (kind == "halt" ? 2 : 1)) break;
    if (cycle - start > 100000) fail("stop_race: records missing after the race");
    repeat (50) @(posedge clk);
  end
  wait_records(records_seen + (kind == "halt" ? 2 : 1), 100000);
  reg_read(REG_STATUS, status);
  if (status[3:0] != (STATUS_ACTIVE | STATUS_HALTED) && status[3:0] != STATUS_HALTED)
    fail($sformatf("stop_race: STATUS 0x%08h after the race", status));
  halt_seen = 1'b1;
endtask

// RESUME and FATAL_CLEAR act only while HALTED or FATAL is set, and one that
// takes effect in the cycle of the halt or the fatal error is ignored. The
// write is moved cycle by cycle across that cycle: one that takes effect
// after it must act, one in it or before it must not.
task test_stop_same_cycle();
  string kinds[2];
  int handshake;
  int rise;
  int rise_calibrated;
  int delay;
  bit acted;
  int unsigned coincident;
  setup_plain_engine();
  u_mem.stall_pct = 0;
  kinds = '{"halt", "fatal"};
  coincident = 0;
  foreach (kinds[k]) begin
    stop_race(kinds[k], 200, handshake, rise, acted);
    if (!acted) fail($sformatf("stop_race %s: a write well after the stop did not act", kinds[k]));
    rise_calibrated = rise;
    delay = handshake - 199;
    for (int offset = -3; offset <= 3; offset++) begin
      int clear_at;
      clear_at = rise_calibrated + offset - delay;
      stop_race(kinds[k], clear_at, handshake, rise, acted);
      $display("[%0t] TB stop %s: handshake %0d, stop seen %0d, acted %0b", $time, kinds[k],
               handshake, rise, acted);
      if (acted != (handshake + 1 > rise))
        fail($sformatf(
             "%s: write taking effect in cycle %0d with the stop seen in cycle %0d %s",
             kinds[k] == "halt" ? "RESUME" : "FATAL_CLEAR",
             handshake + 1,
             rise,
             acted ? "acted" : "was ignored"
             ));
      if (rise == handshake + 1) coincident++;
    end
  end
  $display("[%0t] TB stop_same_cycle: %0d writes in the cycle of the stop", $time, coincident);
  if (coincident < 2) fail("stop_same_cycle: a write never took effect in the cycle of the stop");
  resume();
  finish_case();
endtask

// first cycle out of reset, as the block samples it
bit probe_done;
bit probe_read;
bit probe_write;
bit probe_taken;
bit probe_response;

// Waits for the next reset and records what the register port carries at
// the first edge that samples rst_n high. A fork of it must start before
// apply_reset.
task reset_probe();
  probe_done = 1'b0;
  while (rst_n !== 1'b0) @(posedge clk);
  while (rst_n !== 1'b1) @(posedge clk);
  probe_read = s_axil_arvalid;
  probe_write = s_axil_awvalid || s_axil_wvalid;
  probe_taken = (s_axil_arvalid && s_axil_arready) || (s_axil_awvalid && s_axil_awready) ||
      (s_axil_wvalid && s_axil_wready);
  probe_response = s_axil_rvalid || s_axil_bvalid;
  probe_done = 1'b1;
endtask

// A reset whose first register access, a read of ID or a write of
// IRQ_ENABLE, must be presented in the first cycle with rst_n high and
// must complete correctly. The map then reads its reset values. A write
// counts as presented when its address or its data is, because the master
// may offer the two a few cycles apart. The access is drawn at random
// unless kind names it ("read" or "write").
task reset_and_first_access(string what, string kind = "");
  reg_step_t steps[$];
  bit write_first;
  string access;
  string taken;
  write_first = $urandom_range(1) == 1;
  if (kind == "read") write_first = 1'b0;
  else if (kind == "write") write_first = 1'b1;
  else if (kind != "") fail({what, ": unknown first access ", kind});
  fork
    reset_probe();
  join_none
  // two edges at least, so that a read cut by the reset has ended
  apply_reset($urandom_range(20, 2));
  if (write_first) steps.push_back(step_write(REG_IRQ_ENABLE, 32'h5));
  else steps.push_back(step_expect(REG_ID, EXPECTED_ID));
  reg_script(steps, {what, ": first access after reset"});
  if (!probe_done) fail({what, ": reset probe saw no release of rst_n"});
  if (write_first) access = "write";
  else access = "read";
  if (probe_taken) taken = "taken";
  else taken = "not taken";
  if (write_first ? !probe_write : !probe_read)
    fail({what, ": the first ", access, " after reset was not presented in the first cycle"});
  if (probe_response) fail({what, ": a register response was valid in the first cycle out of reset"});
  $display("[%0t] TB %s: %s presented in the first cycle out of reset, %s in that cycle", $time,
           what, access, taken);
  if (write_first) begin
    steps.push_back(step_expect(REG_IRQ_ENABLE, 32'h5));
    steps.push_back(step_write(REG_IRQ_ENABLE, 32'h0));
    reg_script(steps, {what, ": IRQ_ENABLE written in the first cycle out of reset"});
    shadow.delete();
  end
  expect_reset_state(what);
endtask

// Runs the first command of the case at the next ring entry and checks it
// bit-exact.
task run_first_command(desc_t desc, set_t set, ref check_word_t expected[$], input string what);
  desc_t copy;
  copy = desc;
  copy.tag = desc.tag ^ (32'(records_seen + 1) << 16);
  write_desc(cmd_tail, copy);
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
  u_mem.clear_counters();
  expected_tags.push_back(copy.tag);
  submit((cmd_tail + 1) & (cmd_size - 1));
  wait_records(records_seen + 1, timeout_cycles);
  expect_record((cpl_seen - 1) & (cpl_size - 1), copy.tag, RECORD_DONE, 32'h0, 64'h0, what);
  compare_words(expected, what);
endtask

// Resets while the case's first command runs, at points drawn over all of
// its traffic (+resets=N, three by default). A clean run first counts the
// command's bursts. Each reset lands after a random number of them, short of
// the last two, with no record written yet, while a register read is in
// flight. The first access after the reset must be presented in the first
// cycle with rst_n high, the map must read its reset values, nothing may be
// fetched, and the command must run bit-exact once the host sets up again.
task test_reset_running();
  desc_t desc;
  set_t set;
  check_word_t expected[$];
  int unsigned resets;
  int unsigned bursts;
  need_case();
  if (!$value$plusargs("resets=%d", resets)) resets = 3;
  reg_override[REG_CMD_LOG2SIZE] = 2;
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  run_first_command(desc, set, expected, "reset_running clean run");
  bursts = u_mem.ar_count + u_mem.aw_count;
  if (bursts < 8) fail($sformatf("reset_running: only %0d bursts in the clean run", bursts));

  for (int unsigned r = 0; r < resets; r++) begin
    desc_t copy;
    int unsigned target;
    longint unsigned start;
    string traffic;
    copy = desc;
    copy.tag = desc.tag ^ 32'h00FF_0000;
    write_desc(cmd_tail, copy);
    u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
    u_mem.clear_counters();
    submit((cmd_tail + 1) & (cmd_size - 1));

    // the reset point
    target = $urandom_range(bursts - 2, 2);
    start  = cycle;
    while (u_mem.ar_count + u_mem.aw_count < target) begin
      @(posedge clk);
      if (u_mem.aw_cpl_count != 0) fail("reset_running: record written before the reset point");
      if (cycle - start > timeout_cycles) fail("reset_running: the command stopped moving");
    end
    if (u_mem.aw_cpl_count != 0) fail("reset_running: record written before the reset point");
    traffic = u_mem.outstanding_text();
    $display("[%0t] TB reset_running %0d: reset after %0d of %0d bursts, with %s", $time, r,
             target, bursts, traffic);
    fork
      begin
        logic [31:0] data;
        logic [ 1:0] resp;
        u_axil.read(16'(REG_STATUS), data, resp);
      end
    join_none
    @(posedge clk);
    reset_and_first_access($sformatf("reset_running %0d", r));
    u_mem.clear_counters();
    expect_no_fetch(2000, 0, "after a reset in mid-command");
    program_case();
  end

  run_first_command(desc, set, expected, "reset_running after the last reset");
  finish_case();
endtask

// AXI4 port order seen by the monitor below
bit order_watch;
int unsigned reads_out_of_order;
int unsigned beats_interleaved;
int unsigned responses_out_of_order;
int unsigned read_ids_open_max;

// Counts read bursts that end while an older read burst of another ID is
// still open, read beats that arrive between two beats of another burst,
// write responses that overtake an older write, and the most read IDs open
// at once. IDs are kept in issue order, so the oldest open burst of an ID
// is the one that its next beat or response belongs to.
task watch_port_order();
  int unsigned read_ids[$];
  int unsigned read_seqs[$];
  int unsigned write_ids[$];
  bit open_ids[int unsigned];
  int unsigned seq;
  int last_seq;
  bit last_open;
  seq = 0;
  last_seq = -1;
  last_open = 1'b0;
  reads_out_of_order = 0;
  beats_interleaved = 0;
  responses_out_of_order = 0;
  read_ids_open_max = 0;
  while (order_watch) begin
    @(posedge clk);
    if (m_axi_rvalid && m_axi_rready) begin
      int index;
      index = -1;
      foreach (read_ids[i])
      if (index < 0 && read_ids[i] == int'(m_axi_rid)) index = i;
      if (index >= 0) begin
        if (last_open && last_seq != int'(read_seqs[index])) beats_interleaved++;
        last_seq  = read_seqs[index];
        last_open = !m_axi_rlast;
        if (m_axi_rlast) begin
          if (index != 0) reads_out_of_order++;
          read_ids.delete(index);
          read_seqs.delete(index);
        end
      end
    end
    if (m_axi_arvalid && m_axi_arready) begin
      read_ids.push_back(int'(m_axi_arid));
      read_seqs.push_back(seq++);
      open_ids.delete();
      foreach (read_ids[i]) open_ids[read_ids[i]] = 1'b1;
      if (open_ids.num() > read_ids_open_max) read_ids_open_max = open_ids.num();
    end
    if (m_axi_bvalid && m_axi_bready) begin
      int index;
      index = -1;
      foreach (write_ids[i])
      if (index < 0 && write_ids[i] == int'(m_axi_bid)) index = i;
      if (index > 0) responses_out_of_order++;
      if (index >= 0) write_ids.delete(index);
    end
    if (m_axi_awvalid && m_axi_awready) write_ids.push_back(int'(m_axi_awid));
  end
endtask

// The case's first command under three memory behaviours in one run, each
// bit-exact against the model: short latency in order, long
// random latency with interleaved read data and heavy ready stalls, and
// 300-cycle reads with 10 % stalls. The second must show read bursts
// completed out of issue order, interleaved read beats, write responses out
// of order and more than one read ID open, so that the independence of the
// result from completion order is exercised and not assumed. The first must
// show none of these.
task test_memory_order();
  desc_t desc;
  set_t set;
  check_word_t expected[$];
  string name;
  need_case();
  reg_override[REG_CMD_LOG2SIZE] = 2;
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  for (int profile = 0; profile < 3; profile++) begin
    u_mem.blat_min = 1;
    if (profile == 0) begin
      name = "short latency in order";
      u_mem.lat_min = 1;
      u_mem.lat_max = 4;
      u_mem.stall_pct = 0;
      u_mem.blat_max = 2;
      u_mem.interleave = 1'b0;
      u_mem.in_order = 1'b1;
    end else if (profile == 1) begin
      name = "long latency reordered";
      u_mem.in_order = 1'b0;
      u_mem.lat_min = 1;
      u_mem.lat_max = 900;
      u_mem.stall_pct = 40;
      u_mem.blat_max = 600;
      u_mem.interleave = 1'b1;
    end else begin
      name = "300-cycle reads";
      u_mem.lat_min = 300;
      u_mem.lat_max = 300;
      u_mem.stall_pct = 10;
      u_mem.blat_max = 64;
      u_mem.interleave = 1'b1;
    end
    order_watch = 1'b1;
    fork
      watch_port_order();
    join_none
    run_first_command(desc, set, expected, name);
    order_watch = 1'b0;
    @(posedge clk);
    $display("[%0t] TB memory_order, %s: %0d reads out of order, %0d beats interleaved, %0d write responses out of order, up to %0d read IDs open",
             $time, name, reads_out_of_order, beats_interleaved, responses_out_of_order,
             read_ids_open_max);
    if (profile == 0 && (reads_out_of_order != 0 || beats_interleaved != 0 ||
                         responses_out_of_order != 0))
      fail("memory_order: the in-order memory returned bursts out of order");
    if (profile == 1 && (reads_out_of_order == 0 || beats_interleaved == 0 ||
                         responses_out_of_order == 0 || read_ids_open_max < 2))
      fail("memory_order: the reordering memory did not reorder, so completion order was not exercised");
  end
  finish_case();
endtask
