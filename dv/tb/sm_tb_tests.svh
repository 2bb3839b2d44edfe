// Directed scenarios of tb_top, selected with +test=NAME

localparam longint unsigned PLAIN_CMD_BASE = 'h1_0000;
localparam longint unsigned PLAIN_CPL_BASE = 'h2_0000;
localparam longint unsigned PLAIN_WS_BASE = 'h10_0000;
localparam longint unsigned PLAIN_DATA_BASE = 'h20_0000;
localparam int unsigned PLAIN_RING_LOG2 = 4;
localparam longint unsigned PAGE_BYTES = 4096;

typedef struct {
  string       name;
  int unsigned set_index;
  bit [31:0]   cfg;
  bit [31:0]   t;
  bit [31:0]   bases;
  bit [31:0]   consts;
  desc_t       desc;
} bad_case_t;

function bit [31:0] cfg_word(int unsigned logn, int unsigned l, int unsigned k, int unsigned dnum,
                             bit valid);
  return 32'(logn) | 32'(l) << 8 | 32'(k) << 12 | 32'(dnum) << 16 | 32'(valid) << 31;
endfunction

function bit [31:0] bases_word(int unsigned q, int unsigned b, int unsigned p);
  return 32'(q) | 32'(b) << 8 | 32'(p) << 16;
endfunction

function bit [31:0] err_info_word(bit write, bit [1:0] resp);
  return 32'h100 | 32'(write) << 4 | 32'(resp);
endfunction

function void push_set(ref reg_step_t steps[$], input int unsigned index, input bit [31:0] cfg,
                       input bit [31:0] t, input bit [31:0] bases, input bit [31:0] consts);
  steps.push_back(step_write(REG_SET + SET_STRIDE * index, cfg));
  steps.push_back(step_write(REG_SET + SET_STRIDE * index + 4, t));
  steps.push_back(step_write(REG_SET + SET_STRIDE * index + 8, bases));
  steps.push_back(step_write(REG_SET + SET_STRIDE * index + 'hC, consts));
endfunction

// Rings, workspace and one well-formed set, without any case data. The
// prime table and constant RAM stay undefined, so only commands that end
// before computing can be used.
task setup_plain_engine();
  reg_step_t steps[$];
  steps.push_back(step_write(REG_CMD_BASE_LO, PLAIN_CMD_BASE[31:0]));
  steps.push_back(step_write(REG_CMD_BASE_HI, 32'h0));
  steps.push_back(step_write(REG_CMD_LOG2SIZE, PLAIN_RING_LOG2));
  steps.push_back(step_write(REG_CPL_BASE_LO, PLAIN_CPL_BASE[31:0]));
  steps.push_back(step_write(REG_CPL_BASE_HI, 32'h0));
  steps.push_back(step_write(REG_CPL_LOG2SIZE, PLAIN_RING_LOG2));
  steps.push_back(step_write(REG_WS_BASE_LO, PLAIN_WS_BASE[31:0]));
  steps.push_back(step_write(REG_WS_BASE_HI, 32'h0));
  push_set(steps, 0, cfg_word(12, 2, 4, 1, 1'b1), 32'd65537, bases_word(0, 12, 24), 32'd0);
  steps.push_back(step_write(REG_IRQ_ENABLE, 32'h7));
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE));
  reg_script(steps, "engine setup");
  rings_from_shadow();
endtask

function desc_t plain_desc(bit [31:0] op, bit [31:0] tag);
  desc_t desc;
  desc.op = op;
  desc.tag = tag;
  desc.addr_a = PLAIN_DATA_BASE;
  desc.addr_b = PLAIN_DATA_BASE + 'h1_0000;
  desc.addr_key = PLAIN_DATA_BASE + 'h2_0000;
  desc.addr_out = PLAIN_DATA_BASE + 'h3_0000;
  return desc;
endfunction

task expect_record(int unsigned slot, bit [31:0] tag, int unsigned status, bit [31:0] err_info,
                   longint unsigned err_addr, string what);
  bit [31:0] words[8];
  longint unsigned base;
  longint unsigned addr;
  base = cpl_base + longint'(slot) * RECORD_BYTES;
  for (int w = 0; w < 8; w++) words[w] = peek(base + 4 * w);
  addr = {32'(words[4]), 32'(words[3])};
  if (words[0] != tag)
    fail($sformatf("%s: record tag 0x%08h, expected 0x%08h", what, words[0], tag));
  if (words[1][23:16] != status)
    fail($sformatf("%s: record status %0d, expected %0d", what, words[1][23:16], status));
  if (words[5] != err_info)
    fail($sformatf("%s: record ERR 0x%08h, expected 0x%08h", what, words[5], err_info));
  if (addr != err_addr)
    fail($sformatf("%s: record error address 0x%010h, expected 0x%010h", what, addr, err_addr));
endtask

function void push_err_regs(ref reg_step_t steps[$], input bit [31:0] err_info,
                            input longint unsigned err_addr);
  steps.push_back(step_expect(REG_ERR_INFO, err_info, 32'h113));
  steps.push_back(step_expect(REG_ERR_ADDR_LO, err_addr[31:0]));
  steps.push_back(step_expect(REG_ERR_ADDR_HI, err_addr[63:32]));
endfunction

// Output words of the first command: the first check step after a wait,
// restricted to the command's output region.
task expected_output(desc_t desc, set_t set, ref check_word_t words[$]);
  string tokens[$];
  string file;
  string reason;
  bit seen_wait;
  check_word_t all[$];
  longint unsigned lo;
  longint unsigned hi;
  file = "";
  seen_wait = 1'b0;
  foreach (cs.ops[i]) begin
    split(cs.ops[i], tokens);
    if (tokens[0] == "wait") seen_wait = 1'b1;
    if (tokens[0] == "check" && seen_wait && tokens.size() == 2) begin
      file = tokens[1];
      break;
    end
  end
  if (file == "") fail("case has no check step after a wait");
  reason = read_check_file(cs.path(file), all);
  if (reason != "") fail(reason);
  lo = desc.addr_out;
  hi = lo + out_bytes(desc, set);
  words.delete();
  foreach (all[i]) if (all[i].word * 4 >= lo && all[i].word * 4 < hi) words.push_back(all[i]);
  if (words.size() == 0) fail({file, " holds no word of the first output region"});
endtask

task first_command(output desc_t desc, output set_t set);
  desc = read_desc(0);
  set  = set_from_shadow(desc.op[10:8]);
  if (!set.valid || set.logn < 12) fail("the first command of the case has no valid set");
endtask

task wait_quiet(longint unsigned quiet, longint unsigned timeout, string what);
  longint unsigned start;
  start = cycle;
  forever begin
    repeat (256) @(posedge clk);
    if (u_mem.ar_count > 1 && u_mem.outstanding() == 0
            && u_mem.cycle - u_mem.last_handshake_cycle > quiet)
      break;
    if (cycle - start > timeout) fail($sformatf("%s: memory traffic did not stop", what));
  end
endtask

// nothing may be fetched while the ring is halted
task expect_no_fetch(int unsigned cycles, int unsigned head, string what);
  int unsigned reads;
  int unsigned writes;
  reads  = u_mem.ar_count;
  writes = u_mem.aw_count;
  repeat (cycles) @(posedge clk);
  if (u_mem.ar_count != reads || u_mem.aw_count != writes)
    fail($sformatf("%s: memory traffic while halted", what));
  reg_expect(REG_CMD_HEAD, head, 32'hFFFF_FFFF, what);
endtask

task test_axil_first_cycle_after_reset();
  reg_step_t steps[$];
  bit [31:0] build;
  int unsigned unmapped[$];
  int unsigned zero_regs[$];

  // a read, then a write, in the first cycle out of reset
  reset_and_first_access("axil_first_cycle_after_reset read", "read");
  reset_and_first_access("axil_first_cycle_after_reset write", "write");

  // reset values
  apply_reset(4);
  if (irq !== 1'b0) fail("irq high after reset");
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
  for (int unsigned e = 0; e < 32; e++)
    steps.push_back(step_expect(REG_PRIME + PRIME_STRIDE * e + 'h1C, 32'h0));
  reg_script(steps, "reset value");

  // unmapped offsets read zero and ignore writes
  unmapped = '{
      'h001C,
      'h0028,
      'h003C,
      'h0054,
      'h0074,
      'h0088,
      'h00FC,
      'h0200,
      'h03FC,
      'h0800,
      'h4000,
      'h7FFC
  };
  foreach (unmapped[i]) begin
    steps.push_back(step_write(unmapped[i], 32'hFFFF_FFFF));
    steps.push_back(step_expect(unmapped[i], 32'h0));
  end
  reg_script(steps, "unmapped offset");

  // read/write registers, index width, tables
  steps.push_back(step_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF));
  steps.push_back(step_expect(REG_IRQ_ENABLE, 32'h7));
  steps.push_back(step_write(REG_IRQ_ENABLE, 32'h0));
  steps.push_back(step_write(REG_CMD_BASE_LO, 32'h1234_0000));
  steps.push_back(step_write(REG_CMD_BASE_HI, 32'hFFFF_FF56));
  steps.push_back(step_write(REG_CPL_BASE_LO, 32'h789A_0000));
  steps.push_back(step_write(REG_CPL_BASE_HI, 32'hFFFF_FFBC));
  steps.push_back(step_write(REG_WS_BASE_LO, 32'hDEF0_0000));
  steps.push_back(step_write(REG_WS_BASE_HI, 32'hFFFF_FF12));
  steps.push_back(step_write(REG_CMD_LOG2SIZE, 32'h9));
  steps.push_back(step_write(REG_CPL_LOG2SIZE, 32'h3));
  steps.push_back(step_expect(REG_CMD_BASE_LO, 32'h1234_0000));
  steps.push_back(step_expect(REG_CMD_BASE_HI, 32'(8'h56 & ((1 << (AXI_ADDR_W - 32)) - 1))));
  steps.push_back(step_expect(REG_CPL_BASE_LO, 32'h789A_0000));
  steps.push_back(step_expect(REG_CPL_BASE_HI, 32'(8'hBC & ((1 << (AXI_ADDR_W - 32)) - 1))));
  steps.push_back(step_expect(REG_WS_BASE_LO, 32'hDEF0_0000));
  steps.push_back(step_expect(REG_WS_BASE_HI, 32'(8'h12 & ((1 << (AXI_ADDR_W - 32)) - 1))));
  steps.push_back(step_expect(REG_CMD_LOG2SIZE, 32'h9));
  steps.push_back(step_expect(REG_CPL_LOG2SIZE, 32'h3));
  steps.push_back(step_write(REG_CPL_HEAD, 32'hFFFF_FFFD));
  steps.push_back(step_expect(REG_CPL_HEAD, 32'h5));
  // a size above 12 reads back as written and acts as 12
  steps.push_back(step_write(REG_CPL_LOG2SIZE, 32'hD));
  steps.push_back(step_expect(REG_CPL_LOG2SIZE, 32'hD));
  steps.push_back(step_write(REG_CPL_HEAD, 32'hFFFF_FFFF));
  steps.push_back(step_expect(REG_CPL_HEAD, 32'hFFF));
  steps.push_back(step_write(REG_CPL_HEAD, 32'h0));
  // only the defined fields of a set and of a prime entry are kept
  for (int unsigned w = 0; w < 8; w++)
    steps.push_back(step_write(REG_SET + 5 * SET_STRIDE + 4 * w, '1));
  steps.push_back(step_expect(REG_SET + 5 * SET_STRIDE, 32'h800F_FF1F));
  steps.push_back(step_expect(REG_SET + 5 * SET_STRIDE + 4, 32'h0003_FFFF));
  steps.push_back(step_expect(REG_SET + 5 * SET_STRIDE + 8, 32'h001F_1F1F));
  steps.push_back(step_expect(REG_SET + 5 * SET_STRIDE + 'hC, 32'h0000_1FFF));
  for (int unsigned w = 4; w < 8; w++)
    steps.push_back(step_expect(REG_SET + 5 * SET_STRIDE + 4 * w, 32'h0));
  steps.push_back(step_write(REG_PRIME + 17 * PRIME_STRIDE + 'h1C, '1));
  steps.push_back(step_expect(REG_PRIME + 17 * PRIME_STRIDE + 'h1C, 32'h0));
  push_set(steps, 3, cfg_word(13, 5, 7, 2, 1'b1), 32'h2_0001, bases_word(1, 9, 20), 32'h1ABC);
  steps.push_back(step_expect(REG_SET + 3 * SET_STRIDE, cfg_word(13, 5, 7, 2, 1'b1)));
  steps.push_back(step_expect(REG_SET + 3 * SET_STRIDE + 4, 32'h2_0001));
  steps.push_back(step_expect(REG_SET + 3 * SET_STRIDE + 8, bases_word(1, 9, 20)));
  steps.push_back(step_expect(REG_SET + 3 * SET_STRIDE + 'hC, 32'h1ABC));
  steps.push_back(step_expect(REG_SET + 3 * SET_STRIDE + 'h10, 32'h0));
  for (int unsigned w = 0; w < 7; w++)
    steps.push_back(step_write(REG_PRIME + 17 * PRIME_STRIDE + 4 * w, 32'h4000_0001 + w));
  for (int unsigned w = 0; w < 7; w++)
    steps.push_back(step_expect(REG_PRIME + 17 * PRIME_STRIDE + 4 * w, 32'h4000_0001 + w));
  steps.push_back(step_write(REG_CONST, 32'hCAFE_0001));
  steps.push_back(step_write(REG_CONST + 4 * 8191, 32'hCAFE_1FFF));
  steps.push_back(step_expect(REG_CONST, 32'hCAFE_0001));
  steps.push_back(step_expect(REG_CONST + 4 * 8191, 32'hCAFE_1FFF));
  // RESUME reads back as zero and an empty ring stays idle
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE | CTRL_RESUME));
  steps.push_back(step_expect(REG_CTRL, CTRL_ENABLE));
  steps.push_back(step_write(REG_CTRL, 32'h0));
  steps.push_back(step_expect(REG_STATUS, 32'h0, 32'hF));
  steps.push_back(step_write(REG_IRQ_ENABLE, 32'h7));
  reg_script(steps, "register access");
  repeat (4) @(posedge clk);
  if (irq !== 1'b0) fail("irq high with IRQ_STATUS clear");

  // back to reset values
  apply_reset(3);
  steps.push_back(step_expect(REG_IRQ_ENABLE, 32'h0));
  steps.push_back(step_expect(REG_CMD_BASE_LO, 32'h0));
  steps.push_back(step_expect(REG_SET + 3 * SET_STRIDE, 32'h0));
  steps.push_back(step_expect(REG_CPL_LOG2SIZE, 32'h0));
  reg_script(steps, "after reset");
  if (u_mem.ar_count != 0 || u_mem.aw_count != 0) fail("memory traffic without a command");
endtask

function void mul_bad_cases(bad_case_t base, ref bad_case_t cases[$]);
  bad_case_t item;
  item = base;
  item.name = "opcode 0";
  item.desc.op = 32'h0000_0100;
  cases.push_back(item);
  item = base;
  item.name = "opcode 3";
  item.desc.op = 32'h0000_0103;
  cases.push_back(item);
  item = base;
  item.name = "opcode 0x82";
  item.desc.op = 32'h0000_0182;
  cases.push_back(item);
  item = base;
  item.name = "set never written";
  item.desc.op = 32'h0000_0501;
  cases.push_back(item);
  item = base;
  item.name = "VALID clear";
  item.cfg = cfg_word(12, 2, 4, 1, 1'b0);
  cases.push_back(item);
  item = base;
  item.name = "log2 N 11";
  item.cfg = cfg_word(11, 2, 4, 1, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "log2 N above LOGN_MAX";
  item.cfg = cfg_word(LOGN_MAX + 1, 2, 4, 1, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "l 0";
  item.cfg = cfg_word(12, 0, 4, 1, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "l above L_MAX";
  item.cfg = cfg_word(12, L_MAX + 1, 4, L_MAX + 1, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "dnum 0";
  item.cfg = cfg_word(12, 2, 4, 0, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "dnum above l";
  item.cfg = cfg_word(12, 2, 4, 3, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "k 0";
  item.cfg = cfg_word(12, 2, 0, 1, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "k above L_MAX + 2";
  item.cfg = cfg_word(12, 2, L_MAX + 3, 1, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "t 1";
  item.t = 32'd1;
  cases.push_back(item);
  item = base;
  item.name = "t above 2^17 + 1";
  item.t = 32'h2_0002;
  cases.push_back(item);
  item = base;
  item.name = "q run past entry 31";
  item.bases = bases_word(31, 12, 24);
  cases.push_back(item);
  item = base;
  item.name = "B run past entry 31";
  item.bases = bases_word(0, 29, 24);
  cases.push_back(item);
  item = base;
  item.name = "P run past entry 31";
  item.bases = bases_word(0, 12, 31);
  cases.push_back(item);
  item = base;
  item.name = "directory past word 8191";
  item.consts = 32'd8188;
  cases.push_back(item);
  item = base;
  item.name = "ADDR_A not 4 KiB aligned";
  item.desc.addr_a += 'h800;
  cases.push_back(item);
  item = base;
  item.name = "ADDR_B not 4 KiB aligned";
  item.desc.addr_b += 'h40;
  cases.push_back(item);
  item = base;
  item.name = "ADDR_KEY not 4 KiB aligned";
  item.desc.addr_key += 'h4;
  cases.push_back(item);
  item = base;
  item.name = "ADDR_OUT not 4 KiB aligned";
  item.desc.addr_out += 'h100;
  cases.push_back(item);
  item = base;
  item.name = "MUL with ADDR_OUT not 4 KiB aligned";
  item.desc.op = 32'h0000_0101;
  item.desc.addr_out += 'h200;
  cases.push_back(item);
endfunction

// The rotation engine checks neither t, k nor the B run, and ignores ADDR_B,
// so those rules are left out here. Steps and g are out of range at N = 2^12.
function void rot_bad_cases(bad_case_t base, ref bad_case_t cases[$]);
  bad_case_t item;
  item = base;
  item.name = "opcode 0";
  item.desc.op = 32'h0000_0100;
  cases.push_back(item);
  item = base;
  item.name = "opcode 1 (MUL)";
  item.desc.op = 32'h0000_0101;
  cases.push_back(item);
  item = base;
  item.name = "opcode 2 (MUL_RELIN)";
  item.desc.op = 32'h0000_0102;
  cases.push_back(item);
  item = base;
  item.name = "opcode 6";
  item.desc.op = 32'h0000_0106;
  cases.push_back(item);
  item = base;
  item.name = "opcode 0x83";
  item.desc.op = 32'h0000_0183;
  cases.push_back(item);
  item = base;
  item.name = "set never written";
  item.desc.op = 32'h0000_0503;
  cases.push_back(item);
  item = base;
  item.name = "VALID clear";
  item.cfg = cfg_word(12, 2, 4, 1, 1'b0);
  cases.push_back(item);
  item = base;
  item.name = "log2 N 11";
  item.cfg = cfg_word(11, 2, 4, 1, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "log2 N above LOGN_MAX";
  item.cfg = cfg_word(LOGN_MAX + 1, 2, 4, 1, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "l 0";
  item.cfg = cfg_word(12, 0, 4, 1, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "l above L_MAX";
  item.cfg = cfg_word(12, L_MAX + 1, 4, L_MAX + 1, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "dnum 0";
  item.cfg = cfg_word(12, 2, 4, 0, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "dnum above l";
  item.cfg = cfg_word(12, 2, 4, 3, 1'b1);
  cases.push_back(item);
  item = base;
  item.name = "q run past entry 31";
  item.bases = bases_word(31, 12, 24);
  cases.push_back(item);
  item = base;
  item.name = "P run past entry 31";
  item.bases = bases_word(0, 12, 31);
  cases.push_back(item);
  item = base;
  item.name = "directory past word 8191";
  item.consts = 32'd8188;
  cases.push_back(item);
  item = base;
  item.name = "ADDR_A not 4 KiB aligned";
  item.desc.addr_a += 'h800;
  cases.push_back(item);
  item = base;
  item.name = "ADDR_KEY not 4 KiB aligned";
  item.desc.addr_key += 'h4;
  cases.push_back(item);
  item = base;
  item.name = "ADDR_OUT not 4 KiB aligned";
  item.desc.addr_out += 'h100;
  cases.push_back(item);
  item = base;
  item.name = "CONJ with ADDR_KEY not 4 KiB aligned";
  item.desc.op = 32'h0000_0104;
  item.desc.addr_key += 'h1000 - 'h40;
  cases.push_back(item);
  item = base;
  item.name = "ROTATE step N/2";
  item.desc.galois = 32'd2048;
  cases.push_back(item);
  item = base;
  item.name = "ROTATE step -N/2";
  item.desc.galois = -32'sd2048;
  cases.push_back(item);
  item = base;
  item.name = "ROTATE step 2^31 - 1";
  item.desc.galois = 32'h7FFF_FFFF;
  cases.push_back(item);
  item = base;
  item.name = "ROTATE step -2^31";
  item.desc.galois = 32'h8000_0000;
  cases.push_back(item);
  item = base;
  item.name = "GALOIS g 0";
  item.desc.op = 32'h0000_0105;
  item.desc.galois = 32'd0;
  cases.push_back(item);
  item = base;
  item.name = "GALOIS g 2";
  item.desc.op = 32'h0000_0105;
  item.desc.galois = 32'd2;
  cases.push_back(item);
  item = base;
  item.name = "GALOIS g 2N - 2";
  item.desc.op = 32'h0000_0105;
  item.desc.galois = 32'd8190;
  cases.push_back(item);
  item = base;
  item.name = "GALOIS g 2N";
  item.desc.op = 32'h0000_0105;
  item.desc.galois = 32'd8192;
  cases.push_back(item);
  item = base;
  item.name = "GALOIS g 2N + 1, valid at a larger N";
  item.desc.op = 32'h0000_0105;
  item.desc.galois = 32'd8193;
  cases.push_back(item);
  item = base;
  item.name = "GALOIS g 2^32 - 1";
  item.desc.op = 32'h0000_0105;
  item.desc.galois = 32'hFFFF_FFFF;
  cases.push_back(item);
endfunction

task test_bad_param();
  bad_case_t   cases [$];
  bad_case_t   base;
  int unsigned count;
  reg_step_t   steps [$];

  setup_plain_engine();
  base.name = "";
  base.set_index = 1;
  base.cfg = cfg_word(12, 2, 4, 1, 1'b1);
  base.t = 32'd65537;
  base.bases = bases_word(0, 12, 24);
  base.consts = 32'd0;
  if (ROTATION) begin
    base.desc = plain_desc(32'h0000_0103, 32'h0);
    base.desc.galois = 32'd1;
    rot_bad_cases(base, cases);
  end else begin
    base.desc = plain_desc(32'h0000_0102, 32'h0);
    mul_bad_cases(base, cases);
  end

  count = 0;
  foreach (cases[i]) begin
    int unsigned slot;
    bad_case_t item;
    item = cases[i];
    item.desc.tag = 32'hBAD0_0000 + i;
    $display("[%0t] TB bad_param %0d: %s", $time, i, item.name);
    push_set(steps, item.set_index, item.cfg, item.t, item.bases, item.consts);
    reg_script(steps, item.name);
    slot = cmd_tail;
    write_desc(slot, item.desc);
    expected_tags.push_back(item.desc.tag);
    u_mem.clear_counters();
    submit((cmd_tail + 1) & (cmd_size - 1));
    if (i != 0) begin
      steps.push_back(
          step_expect(
          REG_STATUS, STATUS_ACTIVE | STATUS_HALTED, STATUS_ACTIVE | STATUS_HALTED | STATUS_RUNNING
          ));
      reg_script(steps, "doorbell while halted");
      expect_no_fetch(600, slot, "halted ring");
      resume();
    end
    wait_records(records_seen + 1, 200000);
    expect_record((cpl_seen - 1) & (cpl_size - 1), item.desc.tag, RECORD_BAD_PARAM, 32'h0, 64'h0,
                  item.name);
    if (u_mem.ar_count != 1 || u_mem.ar_cmd_count != 1 || u_mem.aw_count != 1
            || u_mem.aw_cpl_count != 1)
      fail($sformatf(
           "%s: %0d reads and %0d writes, expected the descriptor and the record only",
           item.name,
           u_mem.ar_count,
           u_mem.aw_count
           ));
    steps.push_back(step_expect(REG_STATUS, STATUS_HALTED, 32'hF));
    steps.push_back(step_expect(REG_CMD_HEAD, cmd_tail));
    reg_script(steps, item.name);
    count++;
  end
  resume();
  steps.push_back(step_expect(REG_STATUS, 32'h0, 32'hF));
  reg_script(steps, "after the last resume");
  finish_case();
  $display("[%0t] TB bad_param: %0d commands rejected", $time, count);
endtask

task test_err_desc_fetch();
  bit [31:0] info;
  desc_t desc;
  reg_step_t steps[$];
  setup_plain_engine();
  // a fetch that wrongly succeeds lands on a bad opcode, not on a computation
  desc = plain_desc(32'h0000_0100, 32'h1111_1111);
  write_desc(0, desc);
  u_mem.err_rd_enable = 1'b1;
  u_mem.err_rd_window.lo = cmd_base;
  u_mem.err_rd_window.hi = cmd_base + DESC_BYTES;
  u_mem.err_rd_matches = 0;
  u_mem.clear_counters();
  expected_tags.push_back(32'h0);
  submit(1);
  wait_records(1, 200000);
  info = err_info_word(1'b0, u_mem.err_resp);
  expect_record(0, 32'h0, RECORD_AXI_ERROR, info, cmd_base, "descriptor fetch error");
  if (u_mem.ar_count != 1 || u_mem.aw_count != 1)
    fail($sformatf(
         "descriptor fetch error: %0d reads and %0d writes", u_mem.ar_count, u_mem.aw_count));
  push_err_regs(steps, info, cmd_base);
  steps.push_back(step_expect(REG_STATUS, STATUS_HALTED, 32'hF));
  reg_script(steps, "descriptor fetch error");

  // the next command gets its own record with clean error fields
  u_mem.err_rd_enable = 1'b0;
  desc.tag = 32'h2222_2222;
  write_desc(1, desc);
  expected_tags.push_back(desc.tag);
  resume();
  submit(2);
  wait_records(2, 200000);
  expect_record(1, desc.tag, RECORD_BAD_PARAM, 32'h0, 64'h0, "command after a fetch error");
  resume();
  finish_case();
endtask

task test_err_record_fatal();
  reg_step_t steps[$];
  bit [31:0] info;
  bit [31:0] status;
  longint unsigned start;
  desc_t desc;
  setup_plain_engine();
  desc = plain_desc(32'h0000_0100, 32'h3333_3333);
  write_desc(0, desc);
  u_mem.err_wr_enable = 1'b1;
  u_mem.err_wr_window.lo = cpl_base;
  u_mem.err_wr_window.hi = cpl_base + RECORD_BYTES;
  u_mem.err_wr_matches = 0;
  u_mem.clear_counters();
  submit(1);

  start = cycle;
  forever begin
    reg_read(REG_STATUS, status);
    if (status[3]) break;
    if (cycle - start > 200000) fail("STATUS.FATAL not set after a record write error");
    repeat (16) @(posedge clk);
  end
  if (irq !== 1'b1) fail("irq low with STATUS.FATAL set");
  info = err_info_word(1'b1, u_mem.err_resp);
  steps.push_back(step_expect(REG_IRQ_STATUS, IRQ_FATAL, IRQ_FATAL));
  // still active, and not running while fatal
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_FATAL, 32'hF));
  steps.push_back(step_expect(REG_CMD_HEAD, 32'h0));
  steps.push_back(step_expect(REG_CPL_TAIL, 32'h0));
  push_err_regs(steps, info, cpl_base);
  reg_script(steps, "record write error");
  expect_no_fetch(2000, 0, "fatal engine");
  if (u_mem.refused_words.num() != RECORD_BYTES / 4)
    fail("record write error: refused record not captured");

  // host fixes the cause and asks for the same record again
  u_mem.err_wr_enable = 1'b0;
  u_mem.fill(cpl_base, RECORD_BYTES / 4, 32'hA5A5_A5A5);
  expected_tags.push_back(desc.tag);
  steps.push_back(step_write(REG_IRQ_STATUS, IRQ_FATAL));
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE | CTRL_FATAL_CLEAR));
  reg_script(steps, "fatal clear");
  wait_records(1, 200000);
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
  expect_record(0, desc.tag, RECORD_BAD_PARAM, 32'h0, 64'h0, "rewritten record");
  steps.push_back(step_expect(REG_STATUS, STATUS_HALTED, 32'hF));
  reg_script(steps, "after FATAL_CLEAR");
  resume();
  finish_case();
endtask

// Resets while the first command runs, with bursts open at the memory port
// and a register read in flight, then the case from the start.

// how the register read left in flight ended
bit         inflight_done;
bit         inflight_aborted;
logic [1:0] inflight_resp;

task test_reset_mid_traffic();
  int unsigned resets;
  string tokens[$];
  longint unsigned first_tail;
  need_case();
  if (!$value$plusargs("resets=%d", resets)) resets = 2;
  first_tail = 0;
  foreach (cs.ops[i]) begin
    split(cs.ops[i], tokens);
    if (tokens[0] == "submit" && tokens.size() == 2) begin
      void'(parse_hex(tokens[1], first_tail));
      break;
    end
  end
  if (first_tail == 0) fail("case has no submit step");

  for (int unsigned r = 0; r < resets; r++) begin
    int unsigned target;
    longint unsigned start;
    string what;
    what = $sformatf("reset_mid_traffic %0d", r);
    program_case();
    u_mem.clear_counters();
    submit(int'(first_tail));
    target = $urandom_range(400, 8);
    start  = cycle;
    while (u_mem.ar_count + u_mem.aw_count < target) begin
      @(posedge clk);
      if (u_mem.aw_cpl_count != 0) fail({what, ": record written before the reset point"});
      if (cycle - start > timeout_cycles) fail({what, ": no memory traffic"});
    end
    repeat ($urandom_range(40, 0)) @(posedge clk);
    reg_expect(REG_STATUS, STATUS_ACTIVE | STATUS_RUNNING, 32'hF, {what, ": before reset"});

    // At most two bursts close per edge, so five open here leave some open
    // at the edge before reset, which the port count below must show.
    start = cycle;
    while (port_reads_open + port_writes_open < 5) begin
      @(posedge clk);
      if (u_mem.aw_cpl_count != 0) fail({what, ": record written before the reset point"});
      if (cycle - start > timeout_cycles) fail({what, ": never five bursts open at the port"});
    end

    // a register read is in flight too
    inflight_done = 1'b0;
    fork
      begin
        logic [31:0] data;
        logic [ 1:0] resp;
        u_axil.read(16'(REG_STATUS), data, resp);
        inflight_aborted = u_axil.aborted;
        inflight_resp = resp;
        inflight_done = 1'b1;
      end
    join_none
    @(posedge clk);
    reset_and_first_access(what);
    $display("[%0t] TB %s: %0d reads and %0d writes open at the port before reset", $time, what,
             port_reads_at_reset, port_writes_at_reset);
    if (port_reads_at_reset + port_writes_at_reset == 0)
      fail({what, ": no burst open at the port in the cycle before reset"});
    if (u_mem.aw_cpl_count != 0) fail({what, ": record written before the reset"});
    // transfers in flight are dropped, so the read gets no response
    if (!inflight_done) fail({what, ": the register read in flight did not end"});
    if (!inflight_aborted)
      fail($sformatf(
           "%s: the register read in flight got response %0d instead of being dropped",
           what,
           inflight_resp
           ));
    u_mem.clear_counters();
    expect_no_fetch(500, 0, {what, ": after reset"});
    u_mem.load(cs.path("mem.hex"));
  end

  program_case();
  run_ops(1'b0);
endtask

// AXI error on every burst of one region of the first command, then the
// same command again without errors
task test_axi_error(string target, bit write);
  reg_step_t steps[$];
  string channel;
  desc_t desc;
  set_t set;
  window_t window;
  check_word_t expected[$];
  longint unsigned lb;
  longint unsigned ws_base;
  bit [31:0] info;
  need_case();
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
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
  end else begin
    window.lo = ws_base;
    window.hi = ws_base + ws_limbs(set) * lb;
  end
  channel = "reads";
  if (write) channel = "writes";
  if (write) begin
    u_mem.err_wr_enable  = 1'b1;
    u_mem.err_wr_window  = window;
    u_mem.err_wr_matches = 0;
  end else begin
    u_mem.err_rd_enable  = 1'b1;
    u_mem.err_rd_window  = window;
    u_mem.err_rd_matches = 0;
  end
  $display("[%0t] TB error window 0x%010h..0x%010h on %0s, response %0d from burst %0d", $time,
           window.lo, window.hi, channel, u_mem.err_resp, u_mem.err_after);
  u_mem.clear_counters();
  u_mem.watch_output(desc.addr_out, out_bytes(desc, set), expected);
  expected_tags.push_back(desc.tag);
  submit(1);
  wait_records(1, timeout_cycles);
  if (u_mem.error_events.size() == 0) fail("no burst of the error window got an error response");
  $display("[%0t] TB first error response on beat %0d of the burst at 0x%010h", $time,
           u_mem.error_events[0].beat, u_mem.error_events[0].addr);
  info = err_info_word(u_mem.error_events[0].write, u_mem.err_resp);
  expect_record(0, desc.tag, RECORD_AXI_ERROR, info, u_mem.error_events[0].addr,
                "AXI error record");
  push_err_regs(steps, info, u_mem.error_events[0].addr);
  steps.push_back(step_expect(REG_STATUS, STATUS_HALTED, 32'hF));
  reg_script(steps, "after an AXI error");

  // the same command again, now without errors
  u_mem.end_watch();
  u_mem.err_rd_enable = 1'b0;
  u_mem.err_wr_enable = 1'b0;
  if (cmd_size < 2) fail("command ring too small to repeat the command");
  desc.tag = desc.tag ^ 32'h8000_0000;
  write_desc(1, desc);
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'h5A5A_5A5A);
  expected_tags.push_back(desc.tag);
  resume();
  submit(2);
  wait_records(2, timeout_cycles);
  expect_record(1, desc.tag, RECORD_DONE, 32'h0, 64'h0, "command after an AXI error");
  compare_words(expected, "output after an AXI error");
  // the next descriptor fetch cleared the error registers
  push_err_regs(steps, 32'h0, 64'h0);
  reg_script(steps, "error registers after a clean command");
  finish_case();
endtask

// First limb of a workspace region, in limbs from WS_BASE, and the limbs of
// one polynomial in it
task ws_region(string region, set_t set, output longint unsigned first,
               output longint unsigned poly_limbs, output int unsigned polys);
  longint unsigned lift;
  longint unsigned ten;
  longint unsigned z;
  longint unsigned cp;
  longint unsigned ext;
  longint unsigned accp;
  lift = 0;
  ten  = lift + 4 * set.k;
  z    = ten + 3 * (set.l + set.k);
  cp   = z + 3 * set.k;
  ext  = cp + 3 * set.l;
  accp = ext + set.dnum * (set.l + set.alpha);

  // rotation engine: AC1, AC0, EXT, ACCP, CONV
  if (ROTATION) begin
    ext  = 2 * set.l;
    accp = ext + set.dnum * (set.l + set.alpha);
    if (region == "AC1") begin
      first = 0;
      poly_limbs = set.l;
      polys = 1;
    end else if (region == "ACCP") begin
      first = accp;
      poly_limbs = set.alpha;
      polys = 2;
    end else begin
      fail({"no column-pass input region ", region, " on the rotation engine"});
    end
    return;
  end

  if (region == "TEN") begin
    first = ten;
    poly_limbs = set.l + set.k;
    polys = 3;
  end else if (region == "Z") begin
    first = z;
    poly_limbs = set.k;
    polys = 3;
  end else if (region == "CP") begin
    first = cp;
    poly_limbs = set.l;
    polys = 3;
  end else if (region == "ACCP") begin
    first = accp;
    poly_limbs = set.alpha;
    polys = 2;
  end else begin
    fail({"no column-pass input region ", region});
  end
endtask

// SLVERR on one workspace limb that only a column pass reads (SCALE_A reads
// TEN, SCALE_B reads Z, MODUP reads c2' in CP or sigma_g(c1) in AC1, PCONV
// reads ACCP), so the abort meets the converter while it streams tiles. A
// copy of the command waits in the ring and must not start before RESUME.
task test_slverr_column();
  reg_step_t steps[$];
  desc_t desc;
  desc_t second;
  set_t set;
  window_t window;
  check_word_t expected[$];
  string region;
  int unsigned poly;
  int unsigned limb;
  int unsigned polys;
  longint unsigned first;
  longint unsigned poly_limbs;
  longint unsigned lb;
  longint unsigned ws_base;
  bit [31:0] info;
  need_case();
  if (!$value$plusargs("ws_region=%s", region)) region = "TEN";
  if (!$value$plusargs("ws_poly=%d", poly)) poly = 2;
  if (!$value$plusargs("ws_limb=%d", limb)) limb = 0;
  reg_override[REG_CMD_LOG2SIZE] = 2;
  program_case();
  first_command(desc, set);
  if (!uses_key(desc)) fail("the first command of the case does no key switching");
  expected_output(desc, set, expected);

  // the failing limb
  ws_region(region, set, first, poly_limbs, polys);
  if (poly >= polys || limb >= poly_limbs)
    fail($sformatf(
         "%s holds %0d polynomials of %0d limbs, no limb %0d of polynomial %0d",
         region,
         polys,
         poly_limbs,
         limb,
         poly
         ));
  if (region == "CP" && poly != 2) fail("only c2' in CP is read by a column pass (MODUP)");
  lb = limb_bytes(set);
  ws_base = {32'(shadow_value(REG_WS_BASE_HI)), 32'(shadow_value(REG_WS_BASE_LO))} & ADDR_MASK;
  window.lo = ws_base + (first + poly * poly_limbs + limb) * lb;
  window.hi = window.lo + lb;
  u_mem.err_rd_enable = 1'b1;
  u_mem.err_rd_window = window;
  u_mem.err_rd_matches = 0;
  $display("[%0t] TB error on %s polynomial %0d limb %0d at 0x%010h, burst %0d, response %0d",
           $time, region, poly, limb, window.lo, u_mem.err_after, u_mem.err_resp);

  // the failing command and a clean copy behind it
  u_mem.clear_counters();
  u_mem.watch_output(desc.addr_out, out_bytes(desc, set), expected);
  second = desc;
  second.tag = desc.tag ^ 32'h8000_0000;
  write_desc(1, second);
  expected_tags.push_back(desc.tag);
  expected_tags.push_back(second.tag);
  submit(2);
  wait_records(1, timeout_cycles);
  if (u_mem.error_events.size() == 0)
    fail($sformatf("no read of %s limb 0x%010h got the error (%0d bursts matched)", region,
                   window.lo, u_mem.err_rd_matches));
  if (u_mem.error_events[0].write || !overlaps(u_mem.error_events[0].addr, 1, window))
    fail($sformatf("first error at 0x%010h is not a read of the chosen limb",
                   u_mem.error_events[0].addr));
  info = err_info_word(1'b0, u_mem.err_resp);
  expect_record(0, desc.tag, RECORD_AXI_ERROR, info, u_mem.error_events[0].addr,
                "column pass error record");
  $display("[%0t] TB %0d output bursts issued, the error came at cycle %0d", $time,
           u_mem.aw_watch_count, u_mem.error_events[0].cycle);

  // halted with the copy still in the ring
  push_err_regs(steps, info, u_mem.error_events[0].addr);
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_HALTED, 32'hF));
  steps.push_back(step_expect(REG_IRQ_STATUS, IRQ_HALT, IRQ_HALT));
  steps.push_back(step_expect(REG_CMD_TAIL, 32'h2));
  steps.push_back(step_expect(REG_CPL_TAIL, 32'h1));
  reg_script(steps, "halted after a column pass error");
  if ((shadow_value(REG_IRQ_ENABLE) & IRQ_HALT) != 0 && irq !== 1'b1)
    fail("irq low while halted with IRQ_ENABLE.HALT set");
  expect_no_fetch(5000, 1, "halted after a column pass error");

  // the copy runs after RESUME and must be bit-exact
  u_mem.err_rd_enable = 1'b0;
  u_mem.end_watch();
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'h5A5A_5A5A);
  resume();
  wait_records(2, timeout_cycles);
  expect_record(1, second.tag, RECORD_DONE, 32'h0, 64'h0, "command after RESUME");
  compare_words(expected, "output after a column pass error");
  finish_case();
endtask

task test_ring_wrap();
  desc_t desc;
  set_t set;
  check_word_t expected[$];
  int unsigned iterations;
  int unsigned done;
  bit [31:0] cmd_log2;
  cmd_log2 = 0;
  need_case();
  foreach (cs.regs[i]) if (cs.regs[i].addr == REG_CMD_LOG2SIZE) cmd_log2 = cs.regs[i].data & 32'hF;
  if (cmd_log2 < 1) fail("case command ring holds no command");
  reg_override[REG_CMD_LOG2SIZE] = cmd_log2 > 2 ? 2 : cmd_log2;
  reg_override[REG_CPL_LOG2SIZE] = 1;
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  if (!$value$plusargs("iterations=%d", iterations)) iterations = 7;
  done = 0;
  while (done < iterations) begin
    int unsigned batch;
    int unsigned tail;
    batch = $urandom_range(cmd_size - 1, 1);
    if (batch > iterations - done) batch = iterations - done;
    tail = cmd_tail;
    for (int unsigned b = 0; b < batch; b++) begin
      desc_t copy;
      copy = desc;
      copy.tag = desc.tag ^ ((done + b + 1) << 20);
      write_desc(tail, copy);
      expected_tags.push_back(copy.tag);
      tail = (tail + 1) & (cmd_size - 1);
    end
    u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
    $display("[%0t] TB ring_wrap: %0d commands from slot %0d", $time, batch, cmd_tail);
    submit(tail);
    wait_records(done + batch, timeout_cycles * batch);
    if (last_record[1][23:16] != RECORD_DONE) fail("ring_wrap: command did not complete");
    compare_words(expected, "output in ring_wrap");
    done += batch;
  end
  finish_case();
endtask

task test_cpl_ring_full();
  reg_step_t steps[$];
  desc_t desc;
  desc_t second;
  set_t set;
  check_word_t expected[$];
  longint unsigned quiet;
  need_case();
  reg_override[REG_CPL_LOG2SIZE] = 1;
  program_case();
  if (cmd_size < 2) fail("case command ring holds no command");
  first_command(desc, set);
  expected_output(desc, set, expected);
  if (!$value$plusargs("quiet_cycles=%d", quiet)) quiet = 50000;
  auto_consume = 1'b0;

  expected_tags.push_back(desc.tag);
  submit(1);
  wait_records(1, timeout_cycles);

  // the ring is full now, so the second record has to wait
  second = desc;
  second.tag = desc.tag ^ 32'h4000_0000;
  write_desc(1, second);
  u_mem.fill(desc.addr_out, out_bytes(desc, set) / 4, 32'hA5A5_A5A5);
  u_mem.clear_counters();
  expected_tags.push_back(second.tag);
  submit(2);
  wait_quiet(quiet, timeout_cycles, "cpl_ring_full");
  if (u_mem.aw_cpl_count != 0) fail("record written into a full completion ring");
  steps.push_back(step_expect(REG_CPL_TAIL, 32'h1));
  steps.push_back(step_expect(REG_CMD_HEAD, 32'h1));
  steps.push_back(step_expect(REG_STATUS, STATUS_ACTIVE | STATUS_RUNNING, 32'hF));
  reg_script(steps, "record waiting for room");
  compare_words(expected, "output with the record waiting");

  steps.push_back(step_write(REG_CPL_HEAD, 32'h1));
  reg_script(steps, "room for the record");
  wait_records(2, timeout_cycles);
  expect_record(1, second.tag, RECORD_DONE, 32'h0, 64'h0, "record after room was made");
  auto_consume = 1'b1;
  steps.push_back(step_write(REG_CPL_HEAD, cpl_seen));
  reg_script(steps, "consume");
  finish_case();
endtask

task test_table_write_while_active();
  reg_step_t steps[$];
  bit [31:0] data;
  desc_t desc;
  set_t set;
  check_word_t expected[$];
  int unsigned set_addr;
  int unsigned prime_addr;
  int unsigned const_addr;
  int unsigned attempts;
  bit [31:0] bases;
  longint unsigned start;
  need_case();
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  set_addr = REG_SET + SET_STRIDE * desc.op[10:8];
  bases = shadow_value(set_addr + 8);
  prime_addr = REG_PRIME + PRIME_STRIDE * bases[4:0];
  const_addr = REG_CONST + 4 * set.consts;

  // hold the record response back so the command stays active while we poke
  u_mem.bdelay_enable = 1'b1;
  u_mem.bdelay_window = u_mem.cpl_ring;
  u_mem.bdelay_cycles = 20000;
  u_mem.clear_counters();
  expected_tags.push_back(desc.tag);
  submit(1);
  steps.push_back(step_write(set_addr, 32'h0, RESP_SLVERR));
  reg_script(steps, "table write right after the doorbell");
  attempts = 1;
  start = cycle;
  while (u_mem.aw_cpl_count == 0 || cycle < u_mem.record_aw_cycle + 10000) begin
    case ($urandom_range(
        5
    ))
      // reserved words are refused too
      0: steps.push_back(step_write(set_addr + 4 * $urandom_range(7), $urandom, RESP_SLVERR));
      1: steps.push_back(step_write(prime_addr + 4 * $urandom_range(7), $urandom, RESP_SLVERR));
      2:
      steps.push_back(step_write(
                      const_addr + 4 * $urandom_range(3 + set.dnum), $urandom, RESP_SLVERR));
      3: steps.push_back(step_expect(set_addr, shadow_value(set_addr)));
      4: steps.push_back(step_expect(prime_addr, shadow_value(prime_addr)));
      default: steps.push_back(step_write(REG_IRQ_ENABLE, 32'h7));
    endcase
    reg_script(steps, "table access while active");
    reg_read(const_addr, data, RESP_SLVERR);
    if (data != 0) fail($sformatf("refused CONST read returned 0x%08h", data));
    attempts++;
    if (cycle - start > timeout_cycles) fail("table_write_while_active: no record");
    repeat ($urandom_range(2000, 100)) @(posedge clk);
  end
  $display("[%0t] TB %0d register accesses while active", $time, attempts);
  wait_records(1, timeout_cycles);
  compare_words(expected, "output after refused table writes");

  // accepted again once idle
  steps.push_back(step_expect(REG_STATUS, 32'h0, STATUS_ACTIVE));
  steps.push_back(step_expect(const_addr, shadow_value(const_addr)));
  steps.push_back(step_expect(prime_addr, shadow_value(prime_addr)));
  steps.push_back(step_write(set_addr + 4, shadow_value(set_addr + 4)));
  reg_script(steps, "tables after the command");
  u_mem.bdelay_enable = 1'b0;
  finish_case();
endtask

task test_chained_commands();
  need_case();
  if (cs.get("n_commands", 0) < 2) fail("chained_commands needs a case with two commands or more");
  program_case();
  run_ops(1'b1);
endtask

// A 64-entry command ring fills one 4 KiB page. It is wrapped twice with
// descriptors whose opcode ends them in BAD_PARAM, so each command costs only
// its fetch and its record, and every fetch near the page end is checked by
// the memory model's 4 KiB rule.
task test_ring_wrap64();
  reg_step_t   steps[$];
  desc_t       desc;
  int unsigned total;

  setup_plain_engine();
  steps.push_back(step_write(REG_CTRL, 32'h0));
  steps.push_back(step_write(REG_CMD_LOG2SIZE, 32'd6));
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE));
  reg_script(steps, "64-entry ring");
  rings_from_shadow();
  total = 2 * 64 + 3;
  for (int unsigned i = 0; i < total; i++) begin
    desc = plain_desc(32'h0000_0100, 32'hA000_0000 + i);
    write_desc(cmd_tail, desc);
    expected_tags.push_back(desc.tag);
    submit((cmd_tail + 1) & (cmd_size - 1));
    if (i != 0) resume();
    wait_records(records_seen + 1, 200000);
    expect_record((cpl_seen - 1) & (cpl_size - 1), desc.tag, RECORD_BAD_PARAM, 32'h0, 64'h0,
                  "ring_wrap64");
  end
  resume();
  steps.push_back(step_expect(REG_CMD_HEAD, cmd_tail));
  reg_script(steps, "after the wraps");
  finish_case();
  $display("[%0t] TB ring_wrap64: %0d commands through a 64-entry ring", $time, total);
endtask

// A 64-entry completion ring of 2 KiB is placed in the upper half of a page,
// so slot 63 is the last 32 bytes of that page. The only writable window is
// the ring itself, and each slot is filled with a pattern before its command,
// so a record that runs long, crosses the page or leaves a word unwritten
// fails in the memory model or in the record check.
task test_cpl_ring_page_end();
  reg_step_t       steps[$];
  desc_t           desc;
  window_t         ring;
  longint unsigned base;
  longint unsigned slot_addr;
  int unsigned     total;
  int unsigned     slot;
  int unsigned     page_end_records;

  setup_plain_engine();
  base = PLAIN_CPL_BASE + PAGE_BYTES / 2;
  steps.push_back(step_write(REG_CTRL, 32'h0));
  steps.push_back(step_write(REG_CPL_BASE_LO, base[31:0]));
  steps.push_back(step_write(REG_CPL_LOG2SIZE, 32'd6));
  steps.push_back(step_write(REG_CTRL, CTRL_ENABLE));
  reg_script(steps, "64-entry completion ring at page offset 0x800");
  rings_from_shadow();
  if (cpl_size != 64 || (cpl_base + longint'(cpl_size) * RECORD_BYTES) % PAGE_BYTES != 0)
    fail("cpl_ring_page_end: ring does not end on a page boundary");
  ring.lo = cpl_base;
  ring.hi = cpl_base + longint'(cpl_size) * RECORD_BYTES;
  u_mem.wr_windows.delete();
  u_mem.wr_windows.push_back(ring);

  total = 2 * 64 + 3;
  page_end_records = 0;
  for (int unsigned i = 0; i < total; i++) begin
    slot = cpl_seen & (cpl_size - 1);
    slot_addr = cpl_base + longint'(slot) * RECORD_BYTES;
    u_mem.fill(slot_addr, RECORD_BYTES / 4, 32'hA5A5_A5A5);
    desc = plain_desc(32'h0000_0100, 32'hC000_0000 + i);
    write_desc(cmd_tail, desc);
    expected_tags.push_back(desc.tag);
    submit((cmd_tail + 1) & (cmd_size - 1));
    if (i != 0) resume();
    wait_records(records_seen + 1, 200000);
    expect_record(slot, desc.tag, RECORD_BAD_PARAM, 32'h0, 64'h0, "cpl_ring_page_end");
    if (slot == cpl_size - 1) begin
      if ((slot_addr + RECORD_BYTES) % PAGE_BYTES != 0)
        fail($sformatf("cpl_ring_page_end: slot %0d at 0x%010h is not the page end", slot,
                       slot_addr));
      page_end_records++;
      $display("[%0t] TB cpl_ring_page_end: record %0d written at 0x%010h, last slot of the page",
               $time, i, slot_addr);
    end
  end
  resume();
  steps.push_back(step_expect(REG_CMD_HEAD, cmd_tail));
  steps.push_back(step_expect(REG_CPL_TAIL, cpl_seen));
  reg_script(steps, "after the wraps");
  if (page_end_records < 2)
    fail($sformatf("cpl_ring_page_end: %0d records in the last slot", page_end_records));
  finish_case();
  $display("[%0t] TB cpl_ring_page_end: %0d records, %0d in the last slot of the page", $time,
           total, page_end_records);
endtask

// Ring sizes changed while the engine is idle with both rings empty at index
// 5. A size write clears the index bits of that ring at and above the new
// size, so each ring must stay empty, fetch nothing and write nothing, and
// the next commands must use the slots that the cleared indices name. The
// bench keeps the indices by that rule and compares every read with them.
localparam bit [31:0] RESIZE_TAG = 32'h5E00_0000;

bit resize_watch;
bit resize_quiet;
int unsigned resize_irq_cycles;
longint unsigned resize_reads[$];
longint unsigned resize_writes[$];
bit [31:0] resize_model[int unsigned];

// burst addresses at the memory port, and cycles with irq high while quiet
task watch_resize_ports();
  while (resize_watch) begin
    @(posedge clk);
    if (m_axi_arvalid && m_axi_arready) resize_reads.push_back(longint'(m_axi_araddr));
    if (m_axi_awvalid && m_axi_awready) resize_writes.push_back(longint'(m_axi_awaddr));
    if (resize_quiet && irq) resize_irq_cycles++;
  end
endtask

function bit [31:0] index_mask(bit [31:0] log2size);
  return (32'd1 << ring_log2(log2size)) - 1;
endfunction

task resize_write(int unsigned addr, bit [31:0] data);
  reg_write(addr, data);
  if (addr == REG_CMD_LOG2SIZE) begin
    resize_model[REG_CMD_LOG2SIZE] = data;
    resize_model[REG_CMD_TAIL] &= index_mask(data);
    resize_model[REG_CMD_HEAD] &= index_mask(data);
  end else if (addr == REG_CPL_LOG2SIZE) begin
    resize_model[REG_CPL_LOG2SIZE] = data;
    resize_model[REG_CPL_HEAD] &= index_mask(data);
    resize_model[REG_CPL_TAIL] &= index_mask(data);
  end else if (addr == REG_CMD_TAIL) begin
    resize_model[REG_CMD_TAIL] = data & index_mask(resize_model[REG_CMD_LOG2SIZE]);
  end else if (addr == REG_CPL_HEAD) begin
    resize_model[REG_CPL_HEAD] = data & index_mask(resize_model[REG_CPL_LOG2SIZE]);
  end

  // host ring state follows the model
  rings_from_shadow();
  cmd_tail = resize_model[REG_CMD_TAIL];
  cmd_index_next = resize_model[REG_CMD_HEAD];
  cpl_seen = resize_model[REG_CPL_TAIL];
endtask

task expect_resize_state(string what);
  int unsigned addrs[$];
  string names[$];
  addrs = '{
      REG_CPL_TAIL,
      REG_CPL_HEAD,
      REG_CMD_HEAD,
      REG_CMD_TAIL,
      REG_CPL_LOG2SIZE,
      REG_CMD_LOG2SIZE
  };
  names = '{"CPL_TAIL", "CPL_HEAD", "CMD_HEAD", "CMD_TAIL", "CPL_LOG2SIZE", "CMD_LOG2SIZE"};
  foreach (addrs[i]) begin
    bit [31:0] value;
    reg_read(addrs[i], value);
    if (value != resize_model[addrs[i]])
      fail($sformatf("%s: %s reads 0x%08h, expected 0x%08h", what, names[i], value,
                     resize_model[addrs[i]]));
  end
  reg_expect(REG_STATUS, 32'h0, 32'hF, {what, ": STATUS"});
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'h7, {what, ": IRQ_STATUS"});
endtask

function string resize_burst_text(longint unsigned addr);
  if (addr >= cmd_base && addr < cmd_base + longint'(cmd_size) * DESC_BYTES)
    return $sformatf("0x%010h (command slot %0d)", addr, (addr - cmd_base) / DESC_BYTES);
  if (addr >= cpl_base && addr < cpl_base + longint'(cpl_size) * RECORD_BYTES)
    return $sformatf("0x%010h (completion slot %0d)", addr, (addr - cpl_base) / RECORD_BYTES);
  return $sformatf("0x%010h", addr);
endfunction

task start_resize_quiet();
  u_mem.clear_counters();
  resize_reads.delete();
  resize_writes.delete();
  resize_irq_cycles = 0;
  resize_quiet = 1'b1;
endtask

// No burst, no irq and STATUS clear since start_resize_quiet, watched for
// the given cycles more.
task expect_resize_quiet(int unsigned cycles, string what);
  longint unsigned start;
  bit [31:0] status;
  bit [31:0] status_seen;
  status_seen = 32'h0;
  start = cycle;
  while (cycle - start < cycles) begin
    reg_read(REG_STATUS, status);
    status_seen |= status & 32'hF;
    repeat ($urandom_range(200, 20)) @(posedge clk);
  end
  resize_quiet = 1'b0;
  if (resize_reads.size() != 0)
    fail($sformatf("%s: %0d read bursts, the first at %s", what, resize_reads.size(),
                   resize_burst_text(resize_reads[0])));
  if (resize_writes.size() != 0)
    fail($sformatf("%s: %0d write bursts, the first at %s", what, resize_writes.size(),
                   resize_burst_text(resize_writes[0])));
  if (u_mem.ar_count != 0 || u_mem.aw_count != 0)
    fail($sformatf("%s: the memory took %0d reads and %0d writes", what, u_mem.ar_count,
                   u_mem.aw_count));
  if (resize_irq_cycles != 0)
    fail($sformatf("%s: irq high for %0d cycles", what, resize_irq_cycles));
  if (status_seen != 0) fail($sformatf("%s: STATUS bits 0x%0h seen while idle", what, status_seen));
  expect_resize_state(what);
endtask

// One bad-opcode command at the tail. Its fetch and record must be the only
// bursts and land in the slots that the model gives.
task resize_command(bit [31:0] tag, string what);
  desc_t desc;
  window_t record;
  int unsigned slot;
  int unsigned record_slot;
  longint unsigned fetch_addr;
  string first;
  slot = resize_model[REG_CMD_TAIL];
  record_slot = resize_model[REG_CPL_TAIL];
  fetch_addr = cmd_base + longint'(slot) * DESC_BYTES;
  record.lo = cpl_base + longint'(record_slot) * RECORD_BYTES;
  record.hi = record.lo + RECORD_BYTES;
  desc = plain_desc(32'h0000_0100, tag);
  write_desc(slot, desc);
  u_mem.fill(record.lo, RECORD_BYTES / 4, 32'hA5A5_A5A5);
  u_mem.wr_windows.delete();
  u_mem.wr_windows.push_back(record);
  u_mem.clear_counters();
  resize_reads.delete();
  resize_writes.delete();
  expected_tags.push_back(tag);
  $display("[%0t] TB ring_resize: %s in command slot %0d, record slot %0d", $time, what, slot,
           record_slot);

  resize_write(REG_CMD_TAIL, slot + 1);
  wait_records(records_seen + 1, 200000);
  expect_record(record_slot, tag, RECORD_BAD_PARAM, 32'h0, 64'h0, what);
  if (resize_reads.size() != 1 || resize_reads[0] != fetch_addr) begin
    first = resize_reads.size() == 0 ? "none" : resize_burst_text(resize_reads[0]);
    fail($sformatf("%s: %0d read bursts, the first at %s, expected one fetch at %s", what,
                   resize_reads.size(), first, resize_burst_text(fetch_addr)));
  end
  if (resize_writes.size() != 1 || resize_writes[0] != record.lo) begin
    first = resize_writes.size() == 0 ? "none" : resize_burst_text(resize_writes[0]);
    fail($sformatf("%s: %0d write bursts, the first at %s, expected one record at %s", what,
                   resize_writes.size(), first, resize_burst_text(record.lo)));
  end
  if (u_mem.ar_count != 1 || u_mem.ar_cmd_count != 1 || u_mem.aw_count != 1
          || u_mem.aw_cpl_count != 1)
    fail($sformatf("%s: the memory took %0d reads and %0d writes", what, u_mem.ar_count,
                   u_mem.aw_count));
  resume();
  u_mem.wr_windows.delete();

  // the engine moved on by one and the host consumed the record
  resize_model[REG_CMD_HEAD] = (slot + 1) & index_mask(resize_model[REG_CMD_LOG2SIZE]);
  resize_model[REG_CPL_TAIL] = (record_slot + 1) & index_mask(resize_model[REG_CPL_LOG2SIZE]);
  resize_model[REG_CPL_HEAD] = resize_model[REG_CPL_TAIL];
  expect_resize_state({what, ", after RESUME"});
endtask

task test_ring_resize();
  desc_t desc;
  int unsigned quiet;
  if (!$value$plusargs("quiet_cycles=%d", quiet)) quiet = 5000;
  setup_plain_engine();
  resize_model.delete();
  resize_model[REG_CMD_LOG2SIZE] = PLAIN_RING_LOG2;
  resize_model[REG_CPL_LOG2SIZE] = PLAIN_RING_LOG2;
  resize_model[REG_CMD_TAIL] = 0;
  resize_model[REG_CMD_HEAD] = 0;
  resize_model[REG_CPL_HEAD] = 0;
  resize_model[REG_CPL_TAIL] = 0;
  resize_write(REG_CMD_LOG2SIZE, 32'd3);
  resize_write(REG_CPL_LOG2SIZE, 32'd3);
  resize_watch = 1'b1;
  resize_quiet = 1'b0;
  fork
    watch_resize_ports();
  join_none

  // five commands run to their records
  for (int unsigned i = 0; i < 5; i++) begin
    desc = plain_desc(32'h0000_0100, RESIZE_TAG + i);
    write_desc(cmd_tail, desc);
    expected_tags.push_back(desc.tag);
    submit(cmd_tail + 1);
    if (i != 0) resume();
    wait_records(records_seen + 1, 200000);
    expect_record(i, desc.tag, RECORD_BAD_PARAM, 32'h0, 64'h0, "ring_resize setup");
  end
  resume();
  resize_model[REG_CMD_TAIL] = 5;
  resize_model[REG_CMD_HEAD] = 5;
  resize_model[REG_CPL_TAIL] = 5;
  resize_model[REG_CPL_HEAD] = 5;
  expect_resize_state("five commands done");

  // completion ring to 4 entries and back
  start_resize_quiet();
  resize_write(REG_CPL_LOG2SIZE, 32'd2);
  expect_resize_state("CPL_LOG2SIZE 2 at index 5");
  resize_write(REG_CPL_HEAD, resize_model[REG_CPL_HEAD]);
  expect_resize_state("CPL_HEAD written with its value");
  resize_write(REG_CPL_LOG2SIZE, 32'd3);
  expect_resize_state("CPL_LOG2SIZE 3 again");

  // command ring the same way
  resize_write(REG_CMD_LOG2SIZE, 32'd2);
  expect_resize_state("CMD_LOG2SIZE 2 at index 5");
  resize_write(REG_CMD_TAIL, resize_model[REG_CMD_TAIL]);
  expect_resize_state("CMD_TAIL written with its value");
  resize_write(REG_CMD_LOG2SIZE, 32'd3);
  expect_resize_state("CMD_LOG2SIZE 3 again");
  expect_resize_quiet(quiet, "idle after the size changes");

  resize_command(RESIZE_TAG + 5, "command after the size changes");

  // sizes 8 to 4 and back with no index bit at or above 4 set
  start_resize_quiet();
  resize_write(REG_CMD_LOG2SIZE, 32'd2);
  resize_write(REG_CPL_LOG2SIZE, 32'd2);
  expect_resize_state("both sizes 2 at index 2");
  resize_write(REG_CPL_LOG2SIZE, 32'd3);
  resize_write(REG_CMD_LOG2SIZE, 32'd3);
  expect_resize_state("both sizes 3 at index 2");
  expect_resize_quiet(quiet / 2, "idle after the size changes at index 2");

  resize_command(RESIZE_TAG + 6, "command after the size changes at index 2");
  resize_watch = 1'b0;
  finish_case();
  $display("[%0t] TB ring_resize: %0d commands, both rings resized twice", $time, records_seen);
endtask

// The first command with its output over input a or b (+in_place=a or b).
// Every read of the inputs has its data before the first output write, so the
// result is bit-exact, and the memory model reports a write that overlaps a
// read still in flight. For MUL over a, c2 also covers the start of b.
task test_in_place();
  desc_t desc;
  set_t set;
  window_t out;
  window_t keep;
  check_word_t expected[$];
  string target;
  longint unsigned lb;
  longint unsigned ws_base;
  longint unsigned addr;
  need_case();
  if (!$value$plusargs("in_place=%s", target)) target = "a";
  program_case();
  first_command(desc, set);
  expected_output(desc, set, expected);
  addr = target == "b" ? desc.addr_b : desc.addr_a;
  foreach (expected[i]) expected[i].word = expected[i].word - desc.addr_out / 4 + addr / 4;
  desc.addr_out = addr;
  out.lo = addr;
  out.hi = addr + out_bytes(desc, set);

  // the output must stay off the key, the workspace and the rings
  lb = limb_bytes(set);
  ws_base = {32'(shadow_value(REG_WS_BASE_HI)), 32'(shadow_value(REG_WS_BASE_LO))} & ADDR_MASK;
  keep.lo = ws_base;
  keep.hi = ws_base + ws_limbs(set) * lb;
  if (overlaps(out.lo, out.hi - out.lo, keep)) fail("in-place output reaches the workspace");
  if (uses_key(desc)) begin
    keep.lo = desc.addr_key;
    keep.hi = desc.addr_key + key_bytes(set);
    if (overlaps(out.lo, out.hi - out.lo, keep)) fail("in-place output reaches the key");
  end
  if (overlaps(out.lo, out.hi - out.lo, u_mem.cmd_ring) ||
      overlaps(out.lo, out.hi - out.lo, u_mem.cpl_ring))
    fail("in-place output reaches a ring");
  $display("[%0t] TB output of %0d bytes at 0x%010h over input %s", $time, out.hi - out.lo, out.lo,
           target);

  u_mem.wr_windows.push_back(out);
  write_desc(0, desc);
  expected_tags.push_back(desc.tag);
  u_mem.clear_counters();
  submit(1);
  wait_records(1, timeout_cycles);
  expect_record(0, desc.tag, RECORD_DONE, 32'h0, 64'h0, "in-place command");
  compare_words(expected, "in-place output");
  finish_case();
endtask

`include "sm_tb_accept.svh"

task run_test(string name);
  if (name == "axil_first_cycle_after_reset") test_axil_first_cycle_after_reset();
  else if (name == "bad_param") test_bad_param();
  else if (name == "err_desc_fetch") test_err_desc_fetch();
  else if (name == "err_record_fatal") test_err_record_fatal();
  else if (name == "reset_mid_traffic") test_reset_mid_traffic();
  else if (name == "slverr_key_fetch") test_axi_error("key", 1'b0);
  else if (name == "slverr_input_fetch") test_axi_error("a", 1'b0);
  else if (name == "slverr_output_write") test_axi_error("out", 1'b1);
  else if (name == "slverr_workspace_read") test_axi_error("ws", 1'b0);
  else if (name == "slverr_workspace_write") test_axi_error("ws", 1'b1);
  else if (name == "slverr_column") test_slverr_column();
  else if (name == "ring_wrap") test_ring_wrap();
  else if (name == "ring_wrap64") test_ring_wrap64();
  else if (name == "cpl_ring_page_end") test_cpl_ring_page_end();
  else if (name == "ring_resize") test_ring_resize();
  else if (name == "cpl_ring_full") test_cpl_ring_full();
  else if (name == "table_write_while_active") test_table_write_while_active();
  else if (name == "chained_commands") test_chained_commands();
  else if (name == "enable_clear") test_enable_clear();
  else if (name == "set_write_while_halted") test_set_write_while_halted();
  else if (name == "fatal_after_command") test_fatal_after_command();
  else if (name == "in_place") test_in_place();
  else if (name == "reset_while_stopped") test_reset_while_stopped();
  else if (name == "axil_write_read_same_cycle") test_axil_write_read_same_cycle();
  else if (name == "w1c_same_cycle") test_w1c_same_cycle();
  else if (name == "rw_error_same_cycle") test_rw_error_same_cycle();
  else if (name == "ring4096") test_ring4096();
  else if (name == "error_rules") test_error_rules();
  else if (name == "fatal_rules") test_fatal_rules();
  else if (name == "stop_same_cycle") test_stop_same_cycle();
  else if (name == "reset_running") test_reset_running();
  else if (name == "memory_order") test_memory_order();
  else fail({"unknown test ", name});
endtask
