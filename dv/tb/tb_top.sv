// Top-level bench of sm_top, or of sm_rot_top when SM_ROT_TOP is defined
module tb_top
  import sm_tb_pkg::*;
#(
    parameter int BUTTERFLIES = 16,
    parameter int LOGN_MAX = 14,
    parameter int L_MAX = 8,
    parameter int AXI_DATA_W = 256,
    parameter int MEM_WORDS_LOG2 = 24
);

  localparam int AXI_ADDR_W = 40;
  localparam int AXI_ID_W = 5;
  localparam longint unsigned ADDR_MASK = (64'd1 << AXI_ADDR_W) - 1;

`ifdef SM_ROT_TOP
  localparam bit ROTATION = 1'b1;
`else
  localparam bit ROTATION = 1'b0;
`endif
  localparam bit [31:0] EXPECTED_ID = ROTATION ? ROT_ID_VALUE : ID_VALUE;

  typedef struct {
    bit [31:0]       op;
    bit [31:0]       tag;
    longint unsigned addr_a;
    longint unsigned addr_b;
    longint unsigned addr_key;
    longint unsigned addr_out;
    bit [31:0]       galois;
  } desc_t;

  typedef struct {
    int unsigned logn;
    int unsigned l;
    int unsigned k;
    int unsigned dnum;
    int unsigned alpha;
    bit          valid;
    int unsigned consts;
  } set_t;

  // clock and reset
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT wiring
  logic [            15:0] s_axil_awaddr;
  logic                    s_axil_awvalid;
  logic                    s_axil_awready;
  logic [            31:0] s_axil_wdata;
  logic [             3:0] s_axil_wstrb;
  logic                    s_axil_wvalid;
  logic                    s_axil_wready;
  logic [             1:0] s_axil_bresp;
  logic                    s_axil_bvalid;
  logic                    s_axil_bready;
  logic [            15:0] s_axil_araddr;
  logic                    s_axil_arvalid;
  logic                    s_axil_arready;
  logic [            31:0] s_axil_rdata;
  logic [             1:0] s_axil_rresp;
  logic                    s_axil_rvalid;
  logic                    s_axil_rready;
  logic [    AXI_ID_W-1:0] m_axi_awid;
  logic [  AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [             7:0] m_axi_awlen;
  logic [             2:0] m_axi_awsize;
  logic [             1:0] m_axi_awburst;
  logic                    m_axi_awvalid;
  logic                    m_axi_awready;
  logic [  AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_wvalid;
  logic                    m_axi_wready;
  logic [    AXI_ID_W-1:0] m_axi_bid;
  logic [             1:0] m_axi_bresp;
  logic                    m_axi_bvalid;
  logic                    m_axi_bready;
  logic [    AXI_ID_W-1:0] m_axi_arid;
  logic [  AXI_ADDR_W-1:0] m_axi_araddr;
  logic [             7:0] m_axi_arlen;
  logic [             2:0] m_axi_arsize;
  logic [             1:0] m_axi_arburst;
  logic                    m_axi_arvalid;
  logic                    m_axi_arready;
  logic [    AXI_ID_W-1:0] m_axi_rid;
  logic [  AXI_DATA_W-1:0] m_axi_rdata;
  logic [             1:0] m_axi_rresp;
  logic                    m_axi_rlast;
  logic                    m_axi_rvalid;
  logic                    m_axi_rready;
  logic                    irq;

`ifdef SM_ROT_TOP
  sm_rot_top #(
`else
  sm_top #(
`endif
      .BUTTERFLIES(BUTTERFLIES),
      .LOGN_MAX(LOGN_MAX),
      .L_MAX(L_MAX),
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_ID_W(AXI_ID_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .irq(irq)
  );

  sm_axil_master #(
      .ADDR_W(16)
  ) u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .m_axil_awaddr(s_axil_awaddr),
      .m_axil_awvalid(s_axil_awvalid),
      .m_axil_awready(s_axil_awready),
      .m_axil_wdata(s_axil_wdata),
      .m_axil_wstrb(s_axil_wstrb),
      .m_axil_wvalid(s_axil_wvalid),
      .m_axil_wready(s_axil_wready),
      .m_axil_bresp(s_axil_bresp),
      .m_axil_bvalid(s_axil_bvalid),
      .m_axil_bready(s_axil_bready),
      .m_axil_araddr(s_axil_araddr),
      .m_axil_arvalid(s_axil_arvalid),
      .m_axil_arready(s_axil_arready),
      .m_axil_rdata(s_axil_rdata),
      .m_axil_rresp(s_axil_rresp),
      .m_axil_rvalid(s_axil_rvalid),
      .m_axil_rready(s_axil_rready)
  );

  sm_axi_mem #(
      .DATA_W(AXI_DATA_W),
      .ADDR_W(AXI_ADDR_W),
      .ID_W(AXI_ID_W),
      .MEM_WORDS_LOG2(MEM_WORDS_LOG2)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(m_axi_awid),
      .s_axi_awaddr(m_axi_awaddr),
      .s_axi_awlen(m_axi_awlen),
      .s_axi_awsize(m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata(m_axi_wdata),
      .s_axi_wstrb(m_axi_wstrb),
      .s_axi_wlast(m_axi_wlast),
      .s_axi_wvalid(m_axi_wvalid),
      .s_axi_wready(m_axi_wready),
      .s_axi_bid(m_axi_bid),
      .s_axi_bresp(m_axi_bresp),
      .s_axi_bvalid(m_axi_bvalid),
      .s_axi_bready(m_axi_bready),
      .s_axi_arid(m_axi_arid),
      .s_axi_araddr(m_axi_araddr),
      .s_axi_arlen(m_axi_arlen),
      .s_axi_arsize(m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid(m_axi_rid),
      .s_axi_rdata(m_axi_rdata),
      .s_axi_rresp(m_axi_rresp),
      .s_axi_rlast(m_axi_rlast),
      .s_axi_rvalid(m_axi_rvalid),
      .s_axi_rready(m_axi_rready)
  );

  // Bursts open at the memory port, counted from its handshakes alone, and
  // their number at the last edge before each reset.
  int unsigned port_reads_open;
  int unsigned port_writes_open;
  int unsigned port_reads_at_reset;
  int unsigned port_writes_at_reset;
  bit          port_in_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!port_in_reset) begin
        port_reads_at_reset  <= port_reads_open;
        port_writes_at_reset <= port_writes_open;
      end
      port_reads_open  <= 0;
      port_writes_open <= 0;
      port_in_reset    <= 1'b1;
    end else begin
      port_reads_open <= port_reads_open + 32'(m_axi_arvalid && m_axi_arready) -
          32'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      port_writes_open <= port_writes_open + 32'(m_axi_awvalid && m_axi_awready) -
          32'(m_axi_bvalid && m_axi_bready);
      port_in_reset <= 1'b0;
    end
  end

  bit failed;

  // The first failure ends the run at once.
  function automatic void fail(string reason);
    failed = 1'b1;
    $display("[%0t] TB FAIL %s", $time, reason);
    $fatal(1);
  endfunction

  // Host side of the bench. It lives in a class because Verilator inlines
  // every task called from a module process, and the generated model grew
  // too large to compile.
  class tb_host;

    // run state
    string                  case_dir;
    string                  test_name;
    int unsigned            seed;
    case_data               cs;
    bit                     have_case;
    longint unsigned        timeout_cycles;
    longint unsigned        max_cycles;
    int unsigned            poll_gap;
    // chance in percent that an access goes to a random byte of its word
    int unsigned            unaligned_pct;
    // chance in percent per poll that RESUME or FATAL_CLEAR is written while running
    int unsigned            ctrl_noise_pct;

    // host view of the engine
    bit              [31:0] shadow[int unsigned];
    bit              [31:0] reg_override[int unsigned];
    bit              [31:0] primes[int unsigned];
    longint unsigned        cmd_base;
    longint unsigned        cpl_base;
    int unsigned            cmd_size;
    int unsigned            cpl_size;
    int unsigned            cmd_tail;
    int unsigned            cpl_seen;
    int unsigned            records_seen;
    int unsigned            cmd_index_next;
    bit                     auto_consume;
    bit                     halt_seen;
    longint unsigned        command_cycles;
    bit              [31:0] last_record                [8];
    // tags the next records must carry, when a scenario knows them
    bit              [31:0] expected_tags              [$];

    // register access
    // the slave ignores address bits 1:0
    function bit [15:0] bus_addr(int unsigned addr);
      if ($urandom_range(99) < unaligned_pct) return addr[15:0] | 16'($urandom_range(3));
      return addr[15:0];
    endfunction

    task reg_write(int unsigned addr, bit [31:0] data, bit [1:0] expect_resp = RESP_OKAY);
      u_axil.write(bus_addr(addr), data, expect_resp);
      if (u_axil.error_count != 0) fail({"axil: ", u_axil.first_error});
      if (u_axil.aborted) fail($sformatf("write 0x%04h cut short by reset", addr));
      if (expect_resp == RESP_OKAY) shadow[addr&~3] = data;
    endtask

    task reg_read(int unsigned addr, output bit [31:0] data,
                  input bit [1:0] expect_resp = RESP_OKAY);
      logic [31:0] value;
      logic [ 1:0] resp;
      u_axil.read(bus_addr(addr), value, resp);
      if (u_axil.error_count != 0) fail({"axil: ", u_axil.first_error});
      if (u_axil.aborted) fail($sformatf("read 0x%04h cut short by reset", addr));
      if (resp !== expect_resp)
        fail($sformatf("read 0x%04h got resp %0d, expected %0d", addr, resp, expect_resp));
      data = value;
    endtask

    task reg_expect(int unsigned addr, bit [31:0] expected, bit [31:0] mask, string what);
      bit [31:0] value;
      reg_read(addr, value);
      if ((value & mask) != (expected & mask))
        fail($sformatf(
             "%s: register 0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
             what,
             addr,
             value,
             expected,
             mask
             ));
    endtask

    // register sequences: a write when the mask is zero, else a masked compare
    typedef struct {
      int unsigned addr;
      bit [31:0]   data;
      bit [31:0]   mask;
      bit [1:0]    resp;
    } reg_step_t;

    function reg_step_t step_write(int unsigned addr, bit [31:0] data, bit [1:0] resp = RESP_OKAY);
      reg_step_t step;
      step.addr = addr;
      step.data = data;
      step.mask = 32'h0;
      step.resp = resp;
      return step;
    endfunction

    function reg_step_t step_expect(int unsigned addr, bit [31:0] data,
                                    bit [31:0] mask = 32'hFFFF_FFFF);
      reg_step_t step;
      step.addr = addr;
      step.data = data;
      step.mask = mask;
      step.resp = RESP_OKAY;
      return step;
    endfunction

    task reg_script(ref reg_step_t steps[$], input string what);
      foreach (steps[i]) begin
        if (failed) break;
        if (steps[i].mask == 0) reg_write(steps[i].addr, steps[i].data, steps[i].resp);
        else reg_expect(steps[i].addr, steps[i].data, steps[i].mask, what);
      end
      steps.delete();
    endtask

    function bit [31:0] shadow_value(int unsigned addr);
      if (shadow.exists(addr)) return shadow[addr];
      return 32'h0;
    endfunction

    // memory
    function bit [31:0] peek(longint unsigned addr);
      return u_mem.peek(addr);
    endfunction

    function longint unsigned peek64(longint unsigned addr);
      return {32'(peek(addr + 4)), 32'(peek(addr))};
    endfunction

    function desc_t read_desc(int unsigned slot);
      desc_t desc;
      longint unsigned base;
      base = cmd_base + longint'(slot) * DESC_BYTES;
      desc.op = peek(base);
      desc.tag = peek(base + 4);
      desc.addr_a = peek64(base + 8) & ADDR_MASK;
      desc.addr_b = peek64(base + 16) & ADDR_MASK;
      desc.addr_key = peek64(base + 24) & ADDR_MASK;
      desc.addr_out = peek64(base + 32) & ADDR_MASK;
      desc.galois = peek(base + 40);
      return desc;
    endfunction

    function void write_desc(int unsigned slot, desc_t desc);
      longint unsigned base;
      base = cmd_base + longint'(slot) * DESC_BYTES;
      u_mem.fill(base, DESC_BYTES / 4, 32'h0);
      u_mem.poke(base, desc.op);
      u_mem.poke(base + 4, desc.tag);
      u_mem.poke(base + 8, desc.addr_a[31:0]);
      u_mem.poke(base + 12, desc.addr_a[63:32]);
      u_mem.poke(base + 16, desc.addr_b[31:0]);
      u_mem.poke(base + 20, desc.addr_b[63:32]);
      u_mem.poke(base + 24, desc.addr_key[31:0]);
      u_mem.poke(base + 28, desc.addr_key[63:32]);
      u_mem.poke(base + 32, desc.addr_out[31:0]);
      u_mem.poke(base + 36, desc.addr_out[63:32]);
      // the multiply engine's copies keep bytes 40 to 63 zero, as they always did
      if (ROTATION) u_mem.poke(base + 40, desc.galois);
    endfunction

    function set_t set_from_shadow(int unsigned index);
      set_t set;
      bit [31:0] cfg_word;
      cfg_word = shadow_value(REG_SET + SET_STRIDE * index);
      set.logn = cfg_word[4:0];
      set.l = cfg_word[11:8];
      set.k = cfg_word[15:12];
      set.dnum = cfg_word[19:16];
      set.valid = cfg_word[31];
      set.alpha = set.dnum == 0 ? 0 : (set.l + set.dnum - 1) / set.dnum;
      set.consts = shadow_value(REG_SET + SET_STRIDE * index + 'hC) & 32'h1FFF;
      return set;
    endfunction

    function longint unsigned limb_bytes(set_t set);
      return 64'd4 << set.logn;
    endfunction

    function longint unsigned out_bytes(desc_t desc, set_t set);
      return longint'(desc.op[7:0] == OP_MUL ? 3 : 2) * set.l * limb_bytes(set);
    endfunction

    function longint unsigned key_bytes(set_t set);
      return 2 * longint'(set.dnum) * (set.l + set.alpha) * limb_bytes(set);
    endfunction

    // MUL_RELIN and every rotation opcode read a key
    function bit uses_key(desc_t desc);
      if (ROTATION) return desc.op[7:0] inside {OP_ROTATE, OP_CONJ, OP_GALOIS};
      return desc.op[7:0] == OP_MUL_RELIN;
    endfunction

    function longint unsigned ws_limbs(set_t set);
      if (ROTATION) return 4 * set.l + set.dnum * (set.l + set.alpha) + 2 * set.alpha;
      return 4 * set.k + 3 * (set.l + set.k) + 3 * set.k + 3 * set.l +
          set.dnum * (set.l + set.alpha) + 2 * set.alpha + 2 * set.l;
    endfunction

    // ring state from the registers written so far
    // a size field above 12 acts as 12
    function int unsigned ring_log2(bit [31:0] value);
      if (value[3:0] > 12) return 12;
      return 32'(value[3:0]);
    endfunction

    task rings_from_shadow();
      cmd_base = {32'(shadow_value(REG_CMD_BASE_HI)), 32'(shadow_value(REG_CMD_BASE_LO))} &
          ADDR_MASK;
      cpl_base = {32'(shadow_value(REG_CPL_BASE_HI)), 32'(shadow_value(REG_CPL_BASE_LO))} &
          ADDR_MASK;
      cmd_size = 1 << ring_log2(shadow_value(REG_CMD_LOG2SIZE));
      cpl_size = 1 << ring_log2(shadow_value(REG_CPL_LOG2SIZE));
      u_mem.cmd_ring_enable = 1'b1;
      u_mem.cmd_ring.lo = cmd_base;
      u_mem.cmd_ring.hi = cmd_base + longint'(cmd_size) * DESC_BYTES;
      u_mem.cpl_ring_enable = 1'b1;
      u_mem.cpl_ring.lo = cpl_base;
      u_mem.cpl_ring.hi = cpl_base + longint'(cpl_size) * RECORD_BYTES;
    endtask

    task host_reset_state();
      shadow.delete();
      cmd_tail = 0;
      cpl_seen = 0;
      records_seen = 0;
      cmd_index_next = 0;
      halt_seen = 1'b0;
      command_cycles = 0;
      expected_tags.delete();
    endtask

    task apply_reset(int unsigned cycles);
      rst_n <= 1'b0;
      repeat (cycles) @(posedge clk);
      rst_n <= 1'b1;
      host_reset_state();
    endtask

    // case flow
    task load_case();
      string reason;
      longint unsigned words_log2;
      cs = new(case_dir);
      reason = cs.load();
      if (reason != "") fail(reason);
      // the memory takes any 40-bit address, so the case size only goes to the log
      words_log2 = cs.get("mem_words_log2", 20);
      u_mem.words_log2 = int'(words_log2);
      u_mem.wr_windows = cs.wr_windows;
      u_mem.load(cs.path("mem.hex"));
      timeout_cycles = cs.get("timeout_cycles", 2000000);
      have_case = 1'b1;
    endtask

    task program_case();
      foreach (cs.regs[i]) begin
        bit [31:0] data;
        data = cs.regs[i].data;
        if (reg_override.exists(cs.regs[i].addr & ~3)) data = reg_override[cs.regs[i].addr&~3];
        reg_write(cs.regs[i].addr, data);
      end
      rings_from_shadow();
    endtask

    task submit(int unsigned tail);
      reg_write(REG_CMD_TAIL, tail);
      cmd_tail = tail & (cmd_size - 1);
    endtask

    task inspect_record(int unsigned slot);
      longint unsigned base;
      int unsigned status;
      int unsigned index;
      base = cpl_base + longint'(slot) * RECORD_BYTES;
      for (int w = 0; w < 8; w++) last_record[w] = peek(base + 4 * w);
      index  = last_record[1][15:0];
      status = last_record[1][23:16];
      command_cycles += last_record[2];
      $display("[%0t] TB record %0d: slot %0d tag 0x%08h index %0d status %0d cycles %0d", $time,
               records_seen, slot, last_record[0], index, status, last_record[2]);
      if (index != cmd_index_next)
        fail($sformatf(
             "record in slot %0d has ring index %0d, expected %0d", slot, index, cmd_index_next));
      if (u_mem.record_cycles.exists(u_mem.low_addr(base))) begin
        if (last_record[2] != u_mem.record_cycles[u_mem.low_addr(base)])
          fail($sformatf(
               "record in slot %0d has CYCLES %0d, the bench measured %0d",
               slot,
               last_record[2],
               u_mem.record_cycles[u_mem.low_addr(base)]
               ));
      end
      if (last_record[6] != 0 || last_record[7] != 0)
        fail($sformatf("record in slot %0d has non-zero reserved words", slot));
      if (status == RECORD_DONE && (last_record[3] != 0 || last_record[4] != 0 || last_record[5] != 0))
        fail($sformatf("DONE record in slot %0d carries error fields", slot));
      if (expected_tags.size() != 0) begin
        bit [31:0] tag;
        tag = expected_tags.pop_front();
        if (last_record[0] != tag)
          fail($sformatf(
               "record in slot %0d has tag 0x%08h, expected 0x%08h", slot, last_record[0], tag));
      end
      if (status != RECORD_DONE) halt_seen = 1'b1;
      cmd_index_next = (cmd_index_next + 1) & (cmd_size - 1);
    endtask

    // Reads CPL_TAIL and handles the records that appeared since the last call
    task poll_records();
      bit [31:0] tail;
      bit [31:0] tail_after;
      bit [31:0] irq_status;
      bit [31:0] status;
      int unsigned count;
      reg_read(REG_CPL_TAIL, tail);
      if (tail >= cpl_size)
        fail($sformatf("CPL_TAIL reads 0x%08h with a ring of %0d", tail, cpl_size));
      count = (tail - cpl_seen) & (cpl_size - 1);
      if (count == 0) return;
      for (int unsigned i = 0; i < count; i++) begin
        inspect_record((cpl_seen + i) & (cpl_size - 1));
        records_seen++;
      end
      cpl_seen = tail;

      reg_read(REG_IRQ_STATUS, irq_status);
      if (!irq_status[0]) fail("IRQ_STATUS.RECORD clear after a new record");
      if ((irq_status & shadow_value(REG_IRQ_ENABLE)) != 0 && irq !== 1'b1)
        fail($sformatf(
             "irq low with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h",
             irq_status,
             shadow_value(
                 REG_IRQ_ENABLE
             )
             ));
      if (halt_seen) begin
        reg_read(REG_STATUS, status);
        if (!status[2]) fail("STATUS.HALTED clear after a record that is not DONE");
        if (!irq_status[1]) fail("IRQ_STATUS.HALT clear after a record that is not DONE");
      end
      reg_write(REG_IRQ_STATUS, IRQ_RECORD);
      reg_read(REG_IRQ_STATUS, irq_status);
      reg_read(REG_CPL_TAIL, tail_after);
      if (irq_status[0] && tail_after == tail)
        fail("IRQ_STATUS.RECORD still set after writing one to it");
      if (auto_consume) reg_write(REG_CPL_HEAD, tail);
    endtask

    task wait_records(int unsigned target, longint unsigned timeout);
      longint unsigned start;
      start = cycle;
      forever begin
        poll_records();
        if (records_seen >= target) break;
        // a halted ring fetches nothing until RESUME
        if (halt_seen)
          fail($sformatf(
               "ring halted by record %0d (status %0d) while waiting for %0d records",
               records_seen - 1,
               last_record[1][23:16],
               target
               ));
        if (cycle - start > timeout)
          fail($sformatf(
               "timeout: %0d of %0d records after %0d cycles", records_seen, target, timeout));
        // neither halted nor fatal, so both bits must be ignored and CTRL keep ENABLE only
        if ($urandom_range(99) < ctrl_noise_pct) begin
          bit [31:0] enable;
          enable = shadow_value(REG_CTRL) & CTRL_ENABLE;
          reg_write(REG_CTRL, enable | ($urandom_range(1) ? CTRL_RESUME : 0) |
                    ($urandom_range(1) ? CTRL_FATAL_CLEAR : 0));
          shadow[REG_CTRL] = enable;
          reg_expect(REG_CTRL, enable, 32'h7, "CTRL after RESUME or FATAL_CLEAR while running");
        end
        repeat ($urandom_range(poll_gap, 1)) @(posedge clk);
      end
    endtask

    task compare_words(ref check_word_t words[$], input string what);
      int unsigned mismatches;
      check_word_t first;
      bit [31:0] first_got;
      mismatches = 0;
      if (words.size() == 0) fail($sformatf("%s: no expected words to compare", what));
      foreach (words[i]) begin
        bit [31:0] got;
        if (!u_mem.word_in_range(words[i].word))
          fail($sformatf("%s: word 0x%08h is outside the memory", what, words[i].word));
        got = u_mem.peek(words[i].word * 4);
        if (((got ^ words[i].data) & words[i].mask) != 0) begin
          if (mismatches == 0) begin
            first = words[i];
            first_got = got;
          end
          if (mismatches < 8)
            $display(
                "TB mismatch %s: addr 0x%010h expected 0x%08h got 0x%08h mask 0x%08h",
                what,
                words[i].word * 4,
                words[i].data,
                got,
                words[i].mask
            );
          mismatches++;
        end
      end
      if (mismatches != 0)
        fail($sformatf(
             "%s: %0d of %0d words differ, first at addr 0x%010h expected 0x%08h got 0x%08h",
             what,
             mismatches,
             words.size(),
             first.word * 4,
             first.data,
             first_got
             ));
      $display("[%0t] TB check %s: %0d words match", $time, what, words.size());
    endtask

    task check_file(string name);
      check_word_t words[$];
      string reason;
      reason = read_check_file(cs.path(name), words);
      if (reason != "") fail(reason);
      compare_words(words, name);
    endtask

    task dump(longint unsigned addr, longint unsigned words, string name);
      int fd;
      fd = $fopen(cs.path(name), "w");
      if (fd == 0) fail($sformatf("cannot write %s", cs.path(name)));
      for (longint unsigned i = 0; i < words; i++) $fdisplay(fd, "%08h", peek(addr + 4 * i));
      $fclose(fd);
      $display("[%0t] TB dump %0d words from 0x%010h to %s", $time, words, addr, name);
    endtask

    task add_limbs(longint unsigned dst, longint unsigned src1, longint unsigned src2,
                   int unsigned limbs, int unsigned logn, int unsigned entry);
      longint unsigned n;
      n = 64'd1 << logn;
      for (int unsigned i = 0; i < limbs; i++) begin
        longint unsigned p;
        if (!primes.exists(entry + i)) fail($sformatf("add: no prime for entry %0d", entry + i));
        p = primes[entry+i];
        for (longint unsigned j = 0; j < n; j++) begin
          longint unsigned offset;
          longint unsigned sum;
          offset = 4 * (longint'(i) * n + j);
          sum = longint'(peek(src1 + offset)) + longint'(peek(src2 + offset));
          if (sum >= p) sum -= p;
          u_mem.poke(dst + offset, sum[31:0]);
        end
      end
    endtask

    task resume();
      reg_write(REG_IRQ_STATUS, IRQ_HALT);
      reg_write(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
      halt_seen = 1'b0;
    endtask

    task finish_case();
      bit [31:0] status;
      bit [31:0] head;
      bit [31:0] irq_status;
      int unsigned tries;
      tries = 0;
      forever begin
        reg_read(REG_STATUS, status);
        if (!status[0] || tries > 100) break;
        tries++;
      end
      if (status[0]) fail($sformatf("STATUS 0x%08h still ACTIVE after the last record", status));
      if (status[1]) fail($sformatf("STATUS 0x%08h still RUNNING after the last record", status));
      if (status[3]) fail($sformatf("STATUS 0x%08h FATAL at the end", status));
      reg_read(REG_CMD_HEAD, head);
      if (head != cmd_tail)
        fail($sformatf("CMD_HEAD %0d differs from CMD_TAIL %0d at the end", head, cmd_tail));
      reg_read(REG_IRQ_STATUS, irq_status);
      if (irq !== ((irq_status & shadow_value(REG_IRQ_ENABLE)) != 0))
        fail($sformatf(
             "irq %0b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h",
             irq,
             irq_status,
             shadow_value(
                 REG_IRQ_ENABLE
             )
             ));
      repeat (16) @(posedge clk);
      if (u_mem.outstanding() != 0) fail({"bursts left at the end: ", u_mem.outstanding_text()});
      if (u_mem.in_order && order_watch) begin
        $display("[%0t] TB in-order memory: %0d reads out of order, %0d beats interleaved, %0d write responses out of order",
                 $time, reads_out_of_order, beats_interleaved, responses_out_of_order);
        if (reads_out_of_order != 0 || beats_interleaved != 0 || responses_out_of_order != 0)
          fail("the in-order memory returned bursts out of order");
      end
      $display("[%0t] TB %0d records, %0d command cycles, %0d bench cycles", $time, records_seen,
               command_cycles, cycle);
    endtask

    function bit op_arg_hex(string tokens[$], int index, output longint unsigned value);
      if (index >= tokens.size()) return 0;
      return parse_hex(tokens[index], value);
    endfunction

    function bit op_arg_dec(string tokens[$], int index, output longint unsigned value);
      if (index >= tokens.size()) return 0;
      return parse_dec(tokens[index], value);
    endfunction

    // Runs ops.txt. With hoist set, a submit rings the doorbell once for
    // itself and every later submit up to the next add, resume or count, so
    // commands that do not wait for the host run back to back.
    task run_ops(bit hoist);
      string tokens[$];
      string ahead[$];
      int unsigned rung_until;
      rung_until = 0;
      foreach (cs.ops[i]) begin
        longint unsigned a;
        longint unsigned b;
        longint unsigned c;
        longint unsigned d;
        longint unsigned e;
        longint unsigned f;
        string op;
        split(cs.ops[i], tokens);
        op = tokens[0];
        if (op == "submit") begin
          if (!op_arg_hex(tokens, 1, a)) fail({"bad op: ", cs.ops[i]});
          if (!hoist) begin
            submit(int'(a));
          end else if (i >= rung_until) begin
            int j;
            for (j = i + 1; j < cs.ops.size(); j++) begin
              split(cs.ops[j], ahead);
              if (ahead[0] == "add" || ahead[0] == "resume" || ahead[0] == "count" ||
                  ahead[0] == "end")
                break;
              // a call with an output argument is evaluated even behind a false &&
              if (ahead[0] == "submit") begin
                if (!op_arg_hex(ahead, 1, a)) fail({"bad op: ", cs.ops[j]});
              end
            end
            rung_until = j;
            submit(int'(a));
          end
        end else if (op == "wait") begin
          if (!op_arg_dec(tokens, 1, a)) fail({"bad op: ", cs.ops[i]});
          wait_records(int'(a), timeout_cycles);
        end else if (op == "check") begin
          if (tokens.size() != 2) fail({"bad op: ", cs.ops[i]});
          check_file(tokens[1]);
        end else if (op == "dump") begin
          if (tokens.size() != 4 || !op_arg_hex(tokens, 1, a) || !op_arg_dec(tokens, 2, b))
            fail({"bad op: ", cs.ops[i]});
          dump(a, b, tokens[3]);
        end else if (op == "prime") begin
          if (!op_arg_dec(tokens, 1, a) || !op_arg_hex(tokens, 2, b)) fail({"bad op: ", cs.ops[i]});
          primes[int'(a)] = b[31:0];
        end else if (op == "add") begin
          if (!op_arg_hex(
                  tokens, 1, a
              ) || !op_arg_hex(
                  tokens, 2, b
              ) || !op_arg_hex(
                  tokens, 3, c
              ) || !op_arg_dec(
                  tokens, 4, d
              ) || !op_arg_dec(
                  tokens, 5, e
              ) || !op_arg_dec(
                  tokens, 6, f
              ))
            fail({"bad op: ", cs.ops[i]});
          add_limbs(a, b, c, int'(d), int'(e), int'(f));
        end else if (op == "resume") begin
          resume();
        end else if (op == "count") begin
          u_mem.clear_counters();
        end else if (op == "ring_traffic") begin
          // every burst since the last count was a descriptor fetch or a record write
          if (!op_arg_dec(tokens, 1, a) || !op_arg_dec(tokens, 2, b)) fail({"bad op: ", cs.ops[i]});
          if (u_mem.ar_count != a || u_mem.ar_cmd_count != a || u_mem.aw_count != b
              || u_mem.aw_cpl_count != b)
            fail($sformatf(
                 "%0d reads (%0d descriptor fetches) and %0d writes (%0d records), expected %0d fetches and %0d records only",
                 u_mem.ar_count,
                 u_mem.ar_cmd_count,
                 u_mem.aw_count,
                 u_mem.aw_cpl_count,
                 a,
                 b
                 ));
        end else if (op == "reg") begin
          // a host register write between steps, such as a ring moved while idle
          if (!op_arg_hex(tokens, 1, a) || !op_arg_hex(tokens, 2, b)) fail({"bad op: ", cs.ops[i]});
          reg_write(int'(a), b[31:0]);
          rings_from_shadow();
        end else if (op == "end") begin
          finish_case();
          return;
        end else begin
          fail({"unknown op: ", cs.ops[i]});
        end
      end
      fail("ops.txt has no end step");
    endtask

    task need_case();
      if (!have_case) begin
        if (test_name == "") fail("a case run needs +case=DIR");
        else fail($sformatf("test %s needs +case=DIR", test_name));
      end
    endtask

    `include "sm_tb_tests.svh"

    task main();
      have_case = 1'b0;
      auto_consume = 1'b1;
      rst_n <= 1'b0;
      host_reset_state();
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      process::self().srandom(seed);
      if (!$value$plusargs("case=%s", case_dir)) case_dir = "";
      if (!$value$plusargs("test=%s", test_name)) test_name = "";
      if (!$value$plusargs("poll_gap=%d", poll_gap)) poll_gap = 32;
      if (poll_gap == 0) poll_gap = 1;
      if (!$value$plusargs("axil_unaligned_pct=%d", unaligned_pct)) unaligned_pct = 0;
      if (!$value$plusargs("ctrl_noise_pct=%d", ctrl_noise_pct)) ctrl_noise_pct = 0;
      timeout_cycles = 2000000;
      $display("TB build BUTTERFLIES %0d LOGN_MAX %0d L_MAX %0d AXI_DATA_W %0d seed %0d",
               BUTTERFLIES, LOGN_MAX, L_MAX, AXI_DATA_W, seed);
      if (ROTATION) $display("TB device under test sm_rot_top");
      if (case_dir != "") load_case();
      else begin
        int unsigned words_log2;
        if (!$value$plusargs("mem_words_log2=%d", words_log2)) words_log2 = 20;
        if (words_log2 > MEM_WORDS_LOG2) words_log2 = MEM_WORDS_LOG2;
        u_mem.words_log2 = words_log2;
      end
      if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
        max_cycles = have_case ? timeout_cycles * (cs.get("n_commands", 1) + 4) : 0;
      end

      repeat (16) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (u_mem.in_order) begin
        order_watch = 1'b1;
        fork
          watch_port_order();
        join_none
      end

      if (test_name == "") begin
        need_case();
        program_case();
        run_ops(1'b0);
      end else begin
        run_test(test_name);
      end

      if (!failed) begin
        $display("[%0t] TB PASS", $time);
        $finish;
      end
    endtask

  endclass

  tb_host host;

  always @(posedge clk) begin
    if (!failed && u_mem.error_count != 0) fail({"memory: ", u_mem.first_error});
    if (!failed && u_axil.error_count != 0) fail({"axil: ", u_axil.first_error});
    if (!failed && host != null && host.max_cycles != 0 && cycle > host.max_cycles)
      fail($sformatf("watchdog: %0d cycles", host.max_cycles));
  end

  initial begin
    failed = 1'b0;
    host   = new();
    host.main();
  end

endmodule

`ifdef SM_ROT_TOP
bind sm_rot_top sm_tb_chk #(
`else
bind sm_top sm_tb_chk #(
`endif
    .AXI_DATA_W(AXI_DATA_W),
    .AXI_ADDR_W(AXI_ADDR_W),
    .AXI_ID_W  (AXI_ID_W)
) u_tb_chk (.*);
