// Unit testbench for sm_mac against a behavioural scratchpad and Python vectors.
module tb_mac;

  parameter int BUTTERFLIES = 16;
  parameter int LOGN_MAX = 14;
  parameter int L_MAX = 8;
  parameter int AXI_ADDR_W = 40;
  parameter int ROTATION = 0;

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam int VEC_MAX = 1 << 18;
  localparam int IDLE_LIMIT = 2000;
  localparam int STALL_LIMIT = 50000;
  localparam int LANE_GROUPS = BUTTERFLIES / 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic                pass_valid;
  logic                pass_ready;
  logic [         1:0] pass_op;
  logic [        31:0] pass_slots;
  logic [         1:0] pass_ndig;
  logic                pass_acc_in;
  logic [         4:0] pass_logn;
  logic [        31:0] pass_p;
  logic [        31:0] pass_mu;
  logic [        31:0] pass_half_p;
  logic [        31:0] pass_p_inv;
  logic                pass_skip_c;
  logic                pass_done;
  logic                abort;
  logic                idle;
  logic [         3:0] sp_req_valid;
  logic [         3:0] sp_req_ready;
  logic [         3:0] sp_req_write;
  logic [     4*4-1:0] sp_req_slot;
  logic [4*WIDX_W-1:0] sp_req_word;
  logic [   4*256-1:0] sp_req_wdata;
  logic [         3:0] sp_rd_valid;
  logic [   4*256-1:0] sp_rd_data;

  sm_mac #(
    .LOGN_MAX   (LOGN_MAX),
    .L_MAX      (L_MAX),
    .BUTTERFLIES(BUTTERFLIES),
    .ROTATION   (ROTATION),
    .AXI_ADDR_W (AXI_ADDR_W)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .pass_valid  (pass_valid),
    .pass_ready  (pass_ready),
    .pass_op     (pass_op),
    .pass_slots  (pass_slots),
    .pass_ndig   (pass_ndig),
    .pass_acc_in (pass_acc_in),
    .pass_logn   (pass_logn),
    .pass_p      (pass_p),
    .pass_mu     (pass_mu),
    .pass_half_p (pass_half_p),
    .pass_p_inv  (pass_p_inv),
    .pass_skip_c (pass_skip_c),
    .pass_done   (pass_done),
    .abort       (abort),
    .idle        (idle),
    .sp_req_valid(sp_req_valid),
    .sp_req_ready(sp_req_ready),
    .sp_req_write(sp_req_write),
    .sp_req_slot (sp_req_slot),
    .sp_req_word (sp_req_word),
    .sp_req_wdata(sp_req_wdata),
    .sp_rd_valid (sp_rd_valid),
    .sp_rd_data  (sp_rd_data)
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

  // vectors
  logic [255:0] vec[VEC_MAX];

  function automatic int unsigned field(int line, int index);
    return vec[line][index*32+:32];
  endfunction

  // scratchpad model
  logic [255:0] mem[SLOTS][SLOT_WORDS];
  logic [255:0] snapshot[SLOTS][SLOT_WORDS];

  function automatic logic [255:0] fill_word(int slot, int word);
    return {8{32'hA5000000 ^ 32'(slot << 16) ^ 32'(word)}};
  endfunction

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint last_progress = 0;

  task automatic fail(string what);
    failed++;
    if (failed <= 30) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  // passes accepted and not yet done or dropped, oldest first
  typedef struct {
    int        line;
    int        words;
    int        op;
    bit [15:0] reads;
    bit [15:0] writes;
    longint    accepted;
    bit        aborted;
  } pass_t;

  pass_t outstanding[$];
  int current_line;
  // passes the driver has had accepted and still expects a done for
  int expected_done = 0;
  int    done_count = 0;
  int    accept_count = 0;

  function automatic pass_t decode(int line);
    pass_t info;
    int flags;
    int slots;
    int ndig;
    int words;
    flags = int'(field(line, 0));
    slots = int'(field(line, 1));
    ndig = (flags >> 4) & 15;
    words = 1 << (int'(field(line, 7)) - 3);
    info.line = line;
    info.words = words;
    info.op = flags & 3;
    info.reads = '0;
    info.writes = '0;
    info.accepted = 0;
    info.aborted = 1'b0;
    case (info.op)
      MAC_TENSOR: begin
        for (int i = 0; i < 4; i++) info.reads[(slots>>(4*i))&15] = 1'b1;
        for (int i = 4; i < 7; i++) info.writes[(slots>>(4*i))&15] = 1'b1;
      end
      MAC_KEYIP: begin
        for (int i = 0; i < 3 * ndig; i++) info.reads[(slots>>(4*i))&15] = 1'b1;
        if ((flags >> 8) & 1) begin
          info.reads[(slots>>24)&15] = 1'b1;
          info.reads[(slots>>28)&15] = 1'b1;
        end
        info.writes[(slots>>24)&15] = 1'b1;
        info.writes[(slots>>28)&15] = 1'b1;
      end
      default: begin
        // without c' the third slot must not be read
        for (int i = 0; i < (((flags >> 20) & 1) ? 2 : 3); i++)
          info.reads[(slots>>(4*i))&15] = 1'b1;
        info.writes[(slots>>12)&15] = 1'b1;
      end
    endcase
    return info;
  endfunction

  // ready model: a rate per chain and occasional long stalls per port
  int ready_rate;
  int stall_rate;
  int stall_left[4];
  logic [3:0] ready_mask;
  assign sp_req_ready = sp_req_valid & ready_mask;

  // read data returns three cycles after acceptance
  logic [  3:0] pipe_valid[3];
  logic [255:0] pipe_data [3] [4];
  assign sp_rd_valid = pipe_valid[2];
  always_comb for (int q = 0; q < 4; q++) sp_rd_data[q*256+:256] = pipe_data[2][q];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 3; s++) pipe_valid[s] <= '0;
      ready_mask <= '0;
    end else begin
      logic [3:0] returning;
      logic [255:0] data[4];
      int slot;
      int word;
      bit allowed;

      returning = '0;
      for (int q = 0; q < 4; q++) data[q] = 'x;

      // reads first, then writes of the same cycle
      for (int q = 0; q < 4; q++) begin
        if (sp_req_valid[q] && sp_req_ready[q] && !sp_req_write[q]) begin
          slot = int'(sp_req_slot[q*4+:4]);
          word = int'(sp_req_word[q*WIDX_W+:WIDX_W]);
          allowed = 1'b0;
          foreach (outstanding[i]) begin
            if (outstanding[i].reads[slot] && word < outstanding[i].words) allowed = 1'b1;
          end
          if (!allowed) fail($sformatf("port %0d: read of slot %0d word %0d", q, slot, word));
          returning[q] = 1'b1;
          data[q] = mem[slot][word];
        end
      end
      for (int q = 0; q < 4; q++) begin
        if (sp_req_valid[q] && sp_req_ready[q] && sp_req_write[q]) begin
          slot = int'(sp_req_slot[q*4+:4]);
          word = int'(sp_req_word[q*WIDX_W+:WIDX_W]);
          allowed = 1'b0;
          foreach (outstanding[i]) begin
            if (outstanding[i].writes[slot] && word < outstanding[i].words) allowed = 1'b1;
          end
          if ($test$plusargs("trace"))
            $display("cycle %0d: port %0d writes slot %0d word %0d", cycle, q, slot, word);
          if (!allowed) fail($sformatf("port %0d: write to slot %0d word %0d", q, slot, word));
          else mem[slot][word] = sp_req_wdata[q*256+:256];
        end
      end
      pipe_valid[0] <= returning;
      pipe_valid[1] <= pipe_valid[0];
      pipe_valid[2] <= pipe_valid[1];
      for (int q = 0; q < 4; q++) begin
        pipe_data[0][q] <= data[q];
        pipe_data[1][q] <= pipe_data[0][q];
        pipe_data[2][q] <= pipe_data[1][q];
      end

      for (int q = 0; q < 4; q++) begin
        if (stall_left[q] > 0) begin
          stall_left[q]--;
          ready_mask[q] <= 1'b0;
        end else begin
          if (chance(stall_rate)) stall_left[q] = int'(rnd() % 40);
          ready_mask[q] <= chance(ready_rate);
        end
      end

      if (idle && sp_req_valid != '0) fail("request while idle");
    end
  end

  function automatic string op_name(int op);
    return op == MAC_TENSOR ? "TENSOR" : op == MAC_KEYIP ? "KEYIP" : "FINISH";
  endfunction

  // Cycle bound of a full-rate pass: the accesses of a word on the busiest
  // port, or the products of a word over the lane groups, whichever is more.
  // TENSOR has 7 accesses and KEYIP 4 per digit and 2 more with acc_in, all
  // over four ports, and FINISH has one per port.
  function automatic int pass_limit(int op, int ndig, int acc_in, int words);
    int port_tenths;
    int lane_tenths;
    int products;
    if (op == MAC_TENSOR) begin
      port_tenths = 20;
      products = 3;
    end else if (op == MAC_KEYIP) begin
      port_tenths = acc_in ? 25 : 20;
      products = 2 * ((ndig == 2 || acc_in) ? 2 : 1);
    end else begin
      port_tenths = 10;
      products = 1;
    end
    lane_tenths = 10 * ((products + LANE_GROUPS - 1) / LANE_GROUPS);
    if (op == MAC_KEYIP && LANE_GROUPS >= 2) lane_tenths = 10 * (products / 2);
    return (port_tenths > lane_tenths ? port_tenths : lane_tenths) * words / 10 + 40;
  endfunction

  // pass completion
  longint pass_cycles[$];
  int     pass_ops   [$];

  task automatic compare_pass(pass_t info);
    int bad = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!info.writes[s]) continue;
      for (int w = 0; w < info.words; w++) begin
        if (mem[s][w] !== vec[info.line+1+s*info.words+w]) begin
          bad++;
          if (bad <= 3)
            $display(
              "  slot %0d word %0d: got %h want %h",
              s,
              w,
              mem[s][w],
              vec[info.line+1+s*info.words+w]
            );
        end
      end
    end
    if (bad != 0)
      fail($sformatf(
           "pass at line %0d (flags %h slots %h): %0d words differ",
           info.line,
           field(
             info.line, 0
           ),
           field(
             info.line, 1
           ),
           bad
           ));
    else passed++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (pass_done) begin
        if (outstanding.size() == 0 || outstanding[0].aborted) begin
          fail("pass_done without a running pass");
        end else begin
          pass_t info;
          info = outstanding.pop_front();
          compare_pass(info);
          pass_cycles.push_back(cycle - info.accepted);
          pass_ops.push_back(info.line);
          done_count++;
          last_progress = cycle;
        end
      end
      if (pass_valid && pass_ready) begin
        pass_t info;
        info = decode(current_line);
        info.accepted = cycle;
        outstanding.push_back(info);
        accept_count++;
      end
      if (abort && (pass_ready || pass_done)) fail("pass handshake or done during abort");
      if (cycle - last_progress > STALL_LIMIT) begin
        fail("no progress");
        $display("  outstanding %0d, expected %0d done %0d, abort %0b idle %0b valid %b",
                 outstanding.size(), expected_done, done_count, abort, idle, sp_req_valid);
        if (outstanding.size() != 0)
          $display(
            "  oldest pass line %0d flags %h", outstanding[0].line, field(outstanding[0].line, 0)
          );
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
    cycle <= cycle + 1;
  end

  // pass driver

  task automatic clock(int count);
    repeat (count) @(posedge clk);
  endtask


  task automatic wait_all_done();
    while (done_count != expected_done) @(posedge clk);
  endtask

  task automatic offer(int line);
    int flags;
    flags = int'(field(line, 0));
    current_line <= line;
    pass_op <= 2'(flags & 3);
    pass_ndig <= 2'((flags >> 4) & 3);
    pass_acc_in <= 1'((flags >> 8) & 1);
    pass_slots <= field(line, 1);
    pass_p <= field(line, 2);
    pass_mu <= field(line, 3);
    pass_half_p <= field(line, 4);
    pass_p_inv <= field(line, 5);
    pass_skip_c <= 1'((flags >> 20) & 1);
    pass_logn <= 5'(field(line, 7));
    pass_valid <= 1'b1;
    @(posedge clk);
    while (!pass_ready) @(posedge clk);
    expected_done++;
    if ($test$plusargs("trace")) $display("cycle %0d: accepted line %0d", cycle, line);
  endtask

  // Kept apart from offer: two nonblocking writes of pass_valid in one time
  // step, one from each call, lost the second in simulation.
  task automatic release_pass();
    pass_valid <= 1'b0;
    pass_op <= 'x;
    pass_slots <= 'x;
  endtask

  // abort the running pass, wait for idle and put the slots back
  task automatic abort_pass(int words, int delay, output bit aborted);
    int waited;
    int accepted_before;
    accepted_before = done_count;
    aborted = 1'b0;
    clock(delay);
    // pass_done is sampled here as well, because the monitor may not have
    // counted a done of this very edge yet
    if (pass_done || done_count != accepted_before || outstanding.size() == 0) return;
    aborted = 1'b1;
    abort <= 1'b1;
    if ($test$plusargs("trace")) $display("cycle %0d: abort", cycle);
    outstanding[outstanding.size()-1].aborted = 1'b1;
    waited = 0;
    @(posedge clk);
    while (!idle) begin
      waited++;
      if (waited > IDLE_LIMIT) begin
        fail("no idle after abort");
        break;
      end
      @(posedge clk);
    end
    repeat (int'(rnd() % 5)) begin
      if (!idle || sp_req_valid != '0) fail("activity after idle in abort");
      @(posedge clk);
    end
    abort <= 1'b0;
    void'(outstanding.pop_back());
    expected_done--;
    for (int s = 0; s < SLOTS; s++) begin
      for (int w = 0; w < words; w++) mem[s][w] = snapshot[s][w];
    end
    passed++;
    @(posedge clk);
  endtask

  initial begin
    longint unsigned seed;
    string vectors;
    int chains;
    int line;
    int logn;
    int words;
    int npasses;
    int mode;
    int flags;
    int bad;
    bit aborted;
    int limit;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "vectors.hex";
    rng = seed * 64'h9E3779B97F4A7C15 + 64'd777;
    for (int k = 0; k < 8; k++) void'(rnd());
    $readmemh(vectors, vec);

    pass_valid = 1'b0;
    abort = 1'b0;
    pass_op = '0;
    pass_slots = '0;
    pass_ndig = '0;
    pass_acc_in = 1'b0;
    pass_logn = '0;
    pass_p = '0;
    pass_mu = '0;
    pass_half_p = '0;
    pass_p_inv = '0;
    pass_skip_c = 1'b0;
    ready_rate = 100;
    stall_rate = 0;
    for (int q = 0; q < 4; q++) stall_left[q] = 0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int w = 0; w < SLOT_WORDS; w++) mem[s][w] = fill_word(s, w);
    end

    clock(5);
    rst_n <= 1'b1;
    clock(3);
    if (!idle || !pass_ready) fail("not idle and ready after reset");

    chains = int'(field(0, 0));
    line   = 1;
    for (int c = 0; c < chains; c++) begin
      logn = int'(field(line, 0));
      npasses = int'(field(line, 1));
      mode = int'(field(line, 2));
      words = 1 << (logn - 3);
      case (mode)
        0: begin
          ready_rate = 100;
          stall_rate = 0;
        end
        1: begin
          ready_rate = 85;
          stall_rate = 0;
        end
        2: begin
          ready_rate = 50;
          stall_rate = 1;
        end
        default: begin
          ready_rate = 25;
          stall_rate = 2;
        end
      endcase
      for (int s = 0; s < SLOTS; s++) begin
        for (int w = 0; w < SLOT_WORDS; w++) begin
          mem[s][w] = (w < words) ? vec[line+1+s*words+w] : fill_word(s, w);
        end
      end
      line += 1 + SLOTS * words;

      for (int k = 0; k < npasses; k++) begin
        flags = int'(field(line, 0));
        if (!(((flags >> 12) & 1) && chance(60)) || ((flags >> 16) & 1)) begin
          release_pass();
          wait_all_done();
          clock(int'(rnd() % 6));
        end
        if ((flags >> 16) & 1) begin
          for (int s = 0; s < SLOTS; s++) begin
            for (int w = 0; w < words; w++) snapshot[s][w] = mem[s][w];
          end
          offer(line);
          release_pass();
          abort_pass(words, int'(field(line, 6)), aborted);
          wait_all_done();
          if (aborted) offer(line);
        end else begin
          offer(line);
        end
        line += 1 + SLOTS * words;
      end
      release_pass();
      wait_all_done();

      // the whole image, and the words beyond the pass untouched
      bad = 0;
      for (int s = 0; s < SLOTS; s++) begin
        for (int w = 0; w < SLOT_WORDS; w++) begin
          if (w < words) begin
            if (mem[s][w] !== vec[line-SLOTS*words+s*words+w]) begin
              bad++;
              if (bad <= 4) $display("  end: slot %0d word %0d", s, w);
            end
          end else if (mem[s][w] !== fill_word(s, w)) begin
            bad++;
          end
        end
      end
      if (bad != 0) fail($sformatf("chain %0d: %0d words differ at the end", c, bad));
      else passed++;

      // throughput on the full-rate chain
      if (mode == 0 && c == 0) begin
        for (int k = 0; k < pass_cycles.size(); k++) begin
          flags = int'(field(pass_ops[k], 0));
          $display("chain %0d pass %0d: op %0d ndig %0d acc_in %0d, %0d words in %0d cycles", c, k,
                   flags & 3, (flags >> 4) & 3, (flags >> 8) & 1, words, pass_cycles[k]);
          $display("rate %s ndig %0d acc_in %0d: %0.3f cycles per scratchpad word",
                   op_name((flags & 3)), (flags >> 4) & 3, (flags >> 8) & 1,
                   real'(pass_cycles[k]) / real'(words));
          limit = pass_limit(flags & 3, (flags >> 4) & 3, (flags >> 8) & 1, words);
          if (pass_cycles[k] > limit)
            fail($sformatf("%s took %0d cycles for %0d words, limit %0d", op_name(flags & 3),
                           pass_cycles[k], words, limit));
          else passed++;
        end
      end
      pass_cycles.delete();
      pass_ops.delete();

      // abort while idle
      if (chance(30)) begin
        abort <= 1'b1;
        clock(3);
        if (!idle || sp_req_valid != '0) fail("idle unit not idle under abort");
        else passed++;
        abort <= 1'b0;
        clock(1);
      end
    end

    clock(10);
    if (outstanding.size() != 0) fail("passes left without done");
    $display("seed %0d BUTTERFLIES %0d LOGN_MAX %0d ROTATION %0d chains %0d", seed, BUTTERFLIES,
             LOGN_MAX, ROTATION, chains);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
