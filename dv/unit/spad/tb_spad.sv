// Unit testbench for sm_spad: random client and NTT traffic against a reference memory.
module tb_spad;

  parameter int BUTTERFLIES = 16;
  parameter int LOGN_MAX = 14;
  parameter int L_MAX = 8;
  parameter int AXI_ADDR_W = 40;
  parameter int CLIENTS = 8;

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam int CYCLES = 24000;
  localparam int FILL_END = 2000;
  localparam int HOT_START = 12000;
  localparam int HOT_WARM = 40;
  localparam int HOT_LEN = CLIENTS * 100;
  localparam int HOT_END = HOT_START + HOT_WARM + HOT_LEN + 20;
  localparam int POOL = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic [         CLIENTS-1:0] c_req_valid;
  logic [         CLIENTS-1:0] c_req_ready;
  logic [         CLIENTS-1:0] c_req_write;
  logic [       CLIENTS*4-1:0] c_req_slot;
  logic [  CLIENTS*WIDX_W-1:0] c_req_word;
  logic [     CLIENTS*256-1:0] c_req_wdata;
  logic [         CLIENTS-1:0] c_rd_valid;
  logic [     CLIENTS*256-1:0] c_rd_data;
  logic                        ntt_own;
  logic [                 3:0] ntt_slot;
  logic [       NTT_LANES-1:0] ntt_rd_en;
  logic [       NTT_LANES-1:0] ntt_rd_alt;
  logic [NTT_LANES*WIDX_W-1:0] ntt_rd_word;
  logic [   NTT_LANES*256-1:0] ntt_rd_data;
  logic [       NTT_LANES-1:0] ntt_wr_en;
  logic [       NTT_LANES-1:0] ntt_wr_alt;
  logic [NTT_LANES*WIDX_W-1:0] ntt_wr_word;
  logic [   NTT_LANES*256-1:0] ntt_wr_data;

  sm_spad #(
    .LOGN_MAX   (LOGN_MAX),
    .L_MAX      (L_MAX),
    .BUTTERFLIES(BUTTERFLIES),
    .CLIENTS    (CLIENTS),
    .AXI_ADDR_W (AXI_ADDR_W)
  ) dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .c_req_valid(c_req_valid),
    .c_req_ready(c_req_ready),
    .c_req_write(c_req_write),
    .c_req_slot (c_req_slot),
    .c_req_word (c_req_word),
    .c_req_wdata(c_req_wdata),
    .c_rd_valid (c_rd_valid),
    .c_rd_data  (c_rd_data),
    .ntt_own    (ntt_own),
    .ntt_slot   (ntt_slot),
    .ntt_rd_en  (ntt_rd_en),
    .ntt_rd_alt (ntt_rd_alt),
    .ntt_rd_word(ntt_rd_word),
    .ntt_rd_data(ntt_rd_data),
    .ntt_wr_en  (ntt_wr_en),
    .ntt_wr_alt (ntt_wr_alt),
    .ntt_wr_word(ntt_wr_word),
    .ntt_wr_data(ntt_wr_data)
  );

  // random numbers: xorshift64*, seeded from +seed
  longint unsigned rng;

  function automatic int unsigned rnd();
    rng = rng ^ (rng >> 12);
    rng = rng ^ (rng << 25);
    rng = rng ^ (rng >> 27);
    return int'((rng * 64'h2545F4914F6CDD1D) >> 32);
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic logic [255:0] rnd_word();
    logic [255:0] value;
    for (int k = 0; k < 8; k++) value[k*32+:32] = rnd();
    return value;
  endfunction

  // reference model of the mapping, written from the mapping rules
  function automatic int bank_of(int slot, int word);
    int digits = 0;
    for (int d = 0; d < WIDX_W; d += 2) digits ^= (word >> d) & 3;
    return (slot / 2) * 4 + digits;
  endfunction

  // expected read data
  typedef struct {
    longint       due;
    logic [255:0] data;
    bit           known;
  } expect_t;

  logic    [255:0] ref_mem    [int];
  expect_t         port_expect[  CLIENTS][$];
  expect_t         lane_expect[NTT_LANES][$];

  int              passed = 0;
  int              failed = 0;
  longint          cycle = 0;

  task automatic fail(string what);
    failed++;
    if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  // stimulus state
  int word_pool[POOL];
  int wait_count[CLIENTS];
  int hot_grants[CLIENTS];
  int hot_bank;
  int ntt_left;
  int ntt_gap;
  bit hold[CLIENTS];

  function automatic int pick_word();
    if (chance(85)) return word_pool[rnd()%POOL];
    return int'(rnd() % SLOT_WORDS);
  endfunction

  function automatic bit owned_group(int group);
    return ntt_own && (group == int'(ntt_slot) / 2 || group == NTT_GROUP);
  endfunction

  // one port request with a word in the hot bank
  task automatic hot_request(int port);
    int slot;
    int word;
    slot = (hot_bank / 4) * 2 + int'(rnd() % 2);
    do word = int'(rnd() % SLOT_WORDS); while (bank_of(slot, word) != hot_bank);
    c_req_valid[port] <= 1'b1;
    c_req_write[port] <= chance(50);
    c_req_slot[port*4+:4] <= 4'(slot);
    c_req_word[port*WIDX_W+:WIDX_W] <= WIDX_W'(word);
    c_req_wdata[port*256+:256] <= rnd_word();
  endtask

  task automatic random_request(int port, int load, int write_percent);
    if (chance(load)) begin
      c_req_valid[port] <= 1'b1;
      c_req_write[port] <= chance(write_percent);
      c_req_slot[port*4+:4] <= 4'(rnd() % SLOTS);
      c_req_word[port*WIDX_W+:WIDX_W] <= WIDX_W'(pick_word());
      c_req_wdata[port*256+:256] <= rnd_word();
    end else begin
      c_req_valid[port] <= 1'b0;
      c_req_write[port] <= 1'bx;
      c_req_slot[port*4+:4] <= 'x;
      c_req_word[port*WIDX_W+:WIDX_W] <= 'x;
    end
  endtask

  // NTT accesses for the next cycle, on distinct banks of the owned groups
  task automatic ntt_drive(bit own_next, int slot_next);
    bit used [BANKS];
    int word;
    bit alt;
    int bank;
    for (int b = 0; b < BANKS; b++) used[b] = 1'b0;
    for (int l = 0; l < NTT_LANES; l++) begin
      ntt_rd_en[l] <= 1'b0;
      ntt_wr_en[l] <= 1'b0;
      ntt_rd_word[l*WIDX_W+:WIDX_W] <= 'x;
      ntt_wr_word[l*WIDX_W+:WIDX_W] <= 'x;
      if (own_next) begin
        if (chance(70)) begin
          alt  = chance(50);
          word = pick_word();
          bank = bank_of(alt ? 2 * NTT_GROUP : slot_next, word);
          if (!used[bank]) begin
            used[bank] = 1'b1;
            ntt_rd_en[l] <= 1'b1;
            ntt_rd_alt[l] <= alt;
            ntt_rd_word[l*WIDX_W+:WIDX_W] <= WIDX_W'(word);
          end
        end
        if (chance(70)) begin
          alt  = chance(50);
          word = pick_word();
          bank = bank_of(alt ? 2 * NTT_GROUP : slot_next, word);
          if (!used[bank]) begin
            used[bank] = 1'b1;
            ntt_wr_en[l] <= 1'b1;
            ntt_wr_alt[l] <= alt;
            ntt_wr_word[l*WIDX_W+:WIDX_W] <= WIDX_W'(word);
            ntt_wr_data[l*256+:256] <= rnd_word();
          end
        end
      end
    end
  endtask

  // check the cycle that ends at this edge, then drive the next one
  always @(posedge clk) begin
    if (rst_n) begin
      int bank_hits[BANKS];
      int bank_eligible[BANKS];
      int bank_taken[BANKS];
      int slot;
      int word;
      int bank;
      int key;
      expect_t item;

      // read returns
      for (int p = 0; p < CLIENTS; p++) begin
        if (c_rd_valid[p]) begin
          if (port_expect[p].size() == 0) begin
            fail($sformatf("port %0d: read data without a read", p));
          end else begin
            item = port_expect[p].pop_front();
            if (item.due != cycle) fail($sformatf("port %0d: read due %0d", p, item.due));
            else if (item.known && item.data !== c_rd_data[p*256+:256])
              fail($sformatf("port %0d: read data mismatch", p));
            else passed++;
          end
        end else if (port_expect[p].size() != 0 && port_expect[p][0].due <= cycle) begin
          fail($sformatf("port %0d: read data missing", p));
          void'(port_expect[p].pop_front());
        end
      end
      for (int l = 0; l < NTT_LANES; l++) begin
        if (lane_expect[l].size() != 0 && lane_expect[l][0].due == cycle) begin
          item = lane_expect[l].pop_front();
          if (item.known && item.data !== ntt_rd_data[l*256+:256])
            fail($sformatf("lane %0d: read data mismatch", l));
          else passed++;
        end
      end

      // grants: distinct banks, never in an owned group, one grant where asked
      for (int b = 0; b < BANKS; b++) begin
        bank_hits[b] = 0;
        bank_eligible[b] = 0;
        bank_taken[b] = 0;
      end
      for (int p = 0; p < CLIENTS; p++) begin
        slot = int'(c_req_slot[p*4+:4]);
        word = int'(c_req_word[p*WIDX_W+:WIDX_W]);
        bank = bank_of(slot, word);
        if (c_req_ready[p] && !c_req_valid[p]) fail($sformatf("port %0d: ready without valid", p));
        if (c_req_valid[p] && !owned_group(slot / 2)) bank_eligible[bank]++;
        if (c_req_valid[p] && c_req_ready[p]) begin
          bank_hits[bank]++;
          bank_taken[bank]++;
          if (owned_group(slot / 2)) fail($sformatf("port %0d: granted in an owned group", p));
        end
      end
      for (int l = 0; l < NTT_LANES; l++) begin
        if (ntt_rd_en[l]) begin
          bank_hits[bank_of(ntt_rd_alt[l]?2*NTT_GROUP : int'(ntt_slot),
                            int'(ntt_rd_word[l*WIDX_W+:WIDX_W]))]++;
        end
        if (ntt_wr_en[l]) begin
          bank_hits[bank_of(ntt_wr_alt[l]?2*NTT_GROUP : int'(ntt_slot),
                            int'(ntt_wr_word[l*WIDX_W+:WIDX_W]))]++;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (bank_hits[b] > 1) fail($sformatf("bank %0d: %0d accesses", b, bank_hits[b]));
        if (bank_eligible[b] > 0 && bank_taken[b] != 1)
          fail($sformatf("bank %0d: %0d requests, %0d grants", b, bank_eligible[b], bank_taken[b]));
      end

      // fairness: a waiting port sees every other port granted once at most
      for (int p = 0; p < CLIENTS; p++) begin
        slot = int'(c_req_slot[p*4+:4]);
        if (!c_req_valid[p] || c_req_ready[p]) wait_count[p] = 0;
        else if (!owned_group(slot / 2)) wait_count[p]++;
        if (wait_count[p] > CLIENTS - 1) fail($sformatf("port %0d: waited %0d cycles", p, wait_count[p]));
      end

      // reference memory, reads before writes
      for (int p = 0; p < CLIENTS; p++) begin
        if (c_req_valid[p] && c_req_ready[p] && !c_req_write[p]) begin
          key = int'(c_req_slot[p*4+:4]) * SLOT_WORDS + int'(c_req_word[p*WIDX_W+:WIDX_W]);
          item.due = cycle + 3;
          item.known = ref_mem.exists(key);
          item.data = item.known ? ref_mem[key] : 'x;
          port_expect[p].push_back(item);
        end
      end
      for (int l = 0; l < NTT_LANES; l++) begin
        if (ntt_rd_en[l]) begin
          slot = ntt_rd_alt[l] ? 2 * NTT_GROUP + int'(ntt_slot[0]) : int'(ntt_slot);
          key = slot * SLOT_WORDS + int'(ntt_rd_word[l*WIDX_W+:WIDX_W]);
          item.due = cycle + 3;
          item.known = ref_mem.exists(key);
          item.data = item.known ? ref_mem[key] : 'x;
          lane_expect[l].push_back(item);
        end
      end
      for (int p = 0; p < CLIENTS; p++) begin
        if (c_req_valid[p] && c_req_ready[p] && c_req_write[p]) begin
          key = int'(c_req_slot[p*4+:4]) * SLOT_WORDS + int'(c_req_word[p*WIDX_W+:WIDX_W]);
          ref_mem[key] = c_req_wdata[p*256+:256];
        end
      end
      for (int l = 0; l < NTT_LANES; l++) begin
        if (ntt_wr_en[l]) begin
          slot = ntt_wr_alt[l] ? 2 * NTT_GROUP + int'(ntt_slot[0]) : int'(ntt_slot);
          key = slot * SLOT_WORDS + int'(ntt_wr_word[l*WIDX_W+:WIDX_W]);
          ref_mem[key] = ntt_wr_data[l*256+:256];
        end
      end

      // hot bank: every port keeps a request on one bank
      if (cycle >= HOT_START + HOT_WARM && cycle < HOT_START + HOT_WARM + HOT_LEN) begin
        for (int p = 0; p < CLIENTS; p++) if (c_req_valid[p] && c_req_ready[p]) hot_grants[p]++;
      end
      if (cycle == HOT_START + HOT_WARM + HOT_LEN) begin
        for (int p = 0; p < CLIENTS; p++) begin
          if (hot_grants[p] < 99 || hot_grants[p] > 101)
            fail($sformatf("hot bank: port %0d got %0d of %0d grants", p, hot_grants[p], HOT_LEN));
          else passed++;
        end
      end

      // next cycle: NTT ownership windows
      if ((cycle >= HOT_START - 200 && cycle < HOT_END) || cycle >= CYCLES - 200) begin
        ntt_own <= 1'b0;
        ntt_drive(1'b0, 0);
      end else if (ntt_left > 0) begin
        ntt_left--;
        ntt_own <= (ntt_left > 0);
        ntt_drive(ntt_left > 0, int'(ntt_slot));
        if (ntt_left == 0) ntt_gap = 5 + int'(rnd() % 150);
      end else if (ntt_gap > 0) begin
        ntt_gap--;
        ntt_own <= 1'b0;
        ntt_drive(1'b0, 0);
      end else begin
        slot = int'(rnd() % SLOTS);
        ntt_left = 5 + int'(rnd() % 120);
        ntt_own  <= 1'b1;
        ntt_slot <= 4'(slot);
        ntt_drive(1'b1, slot);
      end

      // next cycle: client requests, held while not granted
      for (int p = 0; p < CLIENTS; p++) begin
        hold[p] = c_req_valid[p] && !c_req_ready[p];
        if (hold[p]) continue;
        if (cycle >= CYCLES - 20) random_request(p, 0, 0);
        else if (cycle >= HOT_START && cycle < HOT_START + HOT_WARM + HOT_LEN) hot_request(p);
        else if (cycle < FILL_END) random_request(p, 70, 85);
        else if (cycle < HOT_START) random_request(p, 40 + 7 * p, 45);
        else random_request(p, 90, 40);
      end
    end
    cycle <= cycle + 1;
  end

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = seed * 64'h9E3779B97F4A7C15 + 64'd12345;
    for (int k = 0; k < 8; k++) void'(rnd());
    for (int k = 0; k < POOL; k++) word_pool[k] = (k < 8) ? k : int'(rnd() % SLOT_WORDS);
    hot_bank = int'(rnd() % (BANKS - 4));
    for (int p = 0; p < CLIENTS; p++) begin
      wait_count[p] = 0;
      hot_grants[p] = 0;
    end
    ntt_left = 0;
    ntt_gap = 50;
    c_req_valid = '0;
    c_req_write = '0;
    c_req_slot = '0;
    c_req_word = '0;
    c_req_wdata = '0;
    ntt_own = 1'b0;
    ntt_slot = '0;
    ntt_rd_en = '0;
    ntt_rd_alt = '0;
    ntt_rd_word = '0;
    ntt_wr_en = '0;
    ntt_wr_alt = '0;
    ntt_wr_word = '0;
    ntt_wr_data = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    for (int p = 0; p < CLIENTS; p++)
    if (port_expect[p].size() != 0) fail($sformatf("port %0d: reads never returned", p));
    $display("seed %0d BUTTERFLIES %0d LOGN_MAX %0d CLIENTS %0d", seed, BUTTERFLIES, LOGN_MAX,
             CLIENTS);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
