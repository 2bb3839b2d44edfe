// Unit testbench of sm_auto and sm_auto_galois against the reference model's vectors.
module tb_auto;

  parameter int LOGN_MAX = 14;
  parameter int L_MAX = 8;
  parameter int BUTTERFLIES = 16;
  parameter int AXI_ADDR_W = 40;

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam int PASS_MAX = 1 << 15;
  localparam int LIMB_MAX = 1 << 18;
  localparam int GALOIS_MAX = 1 << 14;
  localparam int STALL_LIMIT = 20000;
  localparam int IDLE_LIMIT = 2000;
  localparam int GALOIS_LIMIT = 20000;
  // A pass with one buffer takes N/4 cycles, and 16 limbs at N = 2^14 must fit
  // in 66 k cycles, which leaves about 30 cycles of overhead per pass.
  localparam int RATE_SLACK = 32;

  // pass fields, flags and cases written by gen_vectors.py
  localparam int BACK_TO_BACK = 16;
  localparam int FILL = 17;
  localparam int MEASURE = 18;
  localparam int NO_ABORT = 0;
  localparam int ABORT_FILL = 1;
  localparam int ABORT_DRAIN = 2;
  localparam int ABORT_ACCEPTED = 3;
  localparam int ABORT_SECOND = 4;
  localparam int RESET_DRAIN = 5;
  localparam int RESET_FILL = 6;
  localparam int ABORT_IDLE = 7;
  localparam int NO_LIMB = -1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // sm_auto
  logic                pass_valid;
  logic                pass_ready;
  logic [         3:0] pass_src_slot;
  logic [         3:0] pass_dst_slot;
  logic [         4:0] pass_logn;
  logic [        31:0] pass_p;
  logic [  LOGN_MAX:0] pass_h;
  logic                pass_done;
  logic                abort;
  logic                idle;
  logic                sp_req_valid;
  logic                sp_req_ready;
  logic                sp_req_write;
  logic [         3:0] sp_req_slot;
  logic [LOGN_MAX-4:0] sp_req_word;
  logic [       255:0] sp_req_wdata;
  logic                sp_rd_valid;
  logic [       255:0] sp_rd_data;

  sm_auto #(
    .LOGN_MAX   (LOGN_MAX),
    .L_MAX      (L_MAX),
    .BUTTERFLIES(BUTTERFLIES),
    .AXI_ADDR_W (AXI_ADDR_W)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .pass_valid   (pass_valid),
    .pass_ready   (pass_ready),
    .pass_src_slot(pass_src_slot),
    .pass_dst_slot(pass_dst_slot),
    .pass_logn    (pass_logn),
    .pass_p       (pass_p),
    .pass_h       (pass_h),
    .pass_done    (pass_done),
    .abort        (abort),
    .idle         (idle),
    .sp_req_valid (sp_req_valid),
    .sp_req_ready (sp_req_ready),
    .sp_req_write (sp_req_write),
    .sp_req_slot  (sp_req_slot),
    .sp_req_word  (sp_req_word),
    .sp_req_wdata (sp_req_wdata),
    .sp_rd_valid  (sp_rd_valid),
    .sp_rd_data   (sp_rd_data)
  );

  tb_auto_spad #(
    .LOGN_MAX(LOGN_MAX)
  ) spad (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(sp_req_valid),
    .req_ready(sp_req_ready),
    .req_write(sp_req_write),
    .req_slot (sp_req_slot),
    .req_word (sp_req_word),
    .req_wdata(sp_req_wdata),
    .rd_valid (sp_rd_valid),
    .rd_data  (sp_rd_data)
  );

  // sm_auto_galois
  logic                galois_start;
  logic [         7:0] galois_opcode;
  logic [        31:0] galois_arg;
  logic [         4:0] galois_logn;
  logic                galois_done;
  logic [  LOGN_MAX:0] galois_g;
  logic [  LOGN_MAX:0] galois_h;

  sm_auto_galois #(
    .LOGN_MAX(LOGN_MAX)
  ) dut_galois (
    .clk   (clk),
    .rst_n (rst_n),
    .start (galois_start),
    .opcode(galois_opcode),
    .arg   (galois_arg),
    .logn  (galois_logn),
    .done  (galois_done),
    .g     (galois_g),
    .h     (galois_h)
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
    return int'(rnd() % 100) < percent;
  endfunction

  // vectors
  logic [255:0] pass_vec[PASS_MAX];
  logic [255:0] limb_vec[LIMB_MAX];
  logic [255:0] galois_vec[GALOIS_MAX];

  function automatic int unsigned field(logic [255:0] line, int index);
    return line[index*32+:32];
  endfunction

  // results
  int passed = 0;
  int failed = 0;
  bit keep_going = 1'b0;
  longint unsigned seed;
  longint cycle = 0;
  longint last_progress = 0;

  function automatic void summary();
    $display("%0d passed, %0d failed", passed, failed);
  endfunction

  // The quick mode ends at the first failure, which the mutant runner needs.
  function automatic void fail(string what);
    failed++;
    if (failed <= 30) $display("FAIL cycle %0d: %s", cycle, what);
    if (!keep_going) begin
      $display("stopped at the first failure (seed %0d)", seed);
      summary();
      $finish;
    end
  endfunction

  // expected scratchpad image
  logic [255:0] expect_mem[SLOTS][SLOT_WORDS];
  logic [255:0] snapshot[SLOT_WORDS];
  logic [255:0] scratch[SLOT_WORDS];
  longint negated_zeros = 0;
  longint negated_tops = 0;
  longint negated = 0;

  function automatic logic [31:0] coef(logic [255:0] word, int lane);
    return word[lane*32+:32];
  endfunction

  // Output coefficient r takes a[e] with e = r h mod 2N, or p - a[e - N]
  // past N, where a zero stays zero.
  function automatic void automorphism(int src, int dst, int logn, int unsigned p,
                                       int unsigned h);
    int n = 1 << logn;
    for (int r = 0; r < n; r++) begin
      int e;
      int index;
      logic [31:0] a;
      logic [31:0] value;
      e = int'((longint'(r) * longint'(h)) % longint'(2 * n));
      index = e < n ? e : e - n;
      a = coef(expect_mem[src][index/8], index % 8);
      if (e < n) begin
        value = a;
      end else begin
        value = a == 0 ? 32'd0 : p - a;
        negated++;
        if (a == 0) negated_zeros++;
        if (a == p - 1) negated_tops++;
      end
      scratch[r/8][(r%8)*32+:32] = value;
    end
    for (int w = 0; w < n / 8; w++) expect_mem[dst][w] = scratch[w];
  endfunction

  function automatic logic [31:0] residue(int unsigned p);
    int pick = int'(rnd() % 100);
    if (pick < 8) return 0;
    if (pick < 16) return p - 1;
    if (pick < 18) return 1;
    return rnd() % p;
  endfunction

  // pass descriptors
  typedef struct {
    int                    line;
    int                    logn;
    int                    words;
    int                    src;
    int                    dst;
    int unsigned           p;
    int unsigned           g;
    int unsigned           h;
    int                    flags;
    int                    abort_case;
    int                    count;
    int                    limb;
    longint                accepted;
    longint                last_write;
    int                    reads;
    int                    writes;
    bit                    aborted;
    bit [SLOT_WORDS-1:0]   read_seen;
    bit [SLOT_WORDS-1:0]   write_seen;
  } pass_t;

  function automatic pass_t decode(int line);
    pass_t info;
    logic [255:0] v = pass_vec[line];
    int slots = int'(field(v, 4));
    info.line = line;
    info.logn = int'(field(v, 0));
    info.words = 1 << (info.logn - 3);
    info.p = field(v, 1);
    info.g = field(v, 2);
    info.h = field(v, 3);
    info.src = slots & 15;
    info.dst = (slots >> 4) & 15;
    info.flags = slots;
    info.abort_case = int'(field(v, 5));
    info.count = int'(field(v, 6));
    info.limb = int'(field(v, 7));
    info.accepted = 0;
    info.last_write = 0;
    info.reads = 0;
    info.writes = 0;
    info.aborted = 1'b0;
    info.read_seen = '0;
    info.write_seen = '0;
    return info;
  endfunction

  function automatic string describe(pass_t info);
    return $sformatf("pass %0d (log2 N %0d, g %0d, h %0d, p %0d, slot %0d to %0d)", info.line,
                     info.logn, info.g, info.h, info.p, info.src, info.dst);
  endfunction

  // first wrong coefficient of a word, as the designer wants to see it
  function automatic string word_diff(pass_t info, int word, logic [255:0] got,
                                      logic [255:0] want);
    for (int j = 0; j < 8; j++) begin
      if (coef(got, j) !== coef(want, j)) begin
        int r = 8 * word + j;
        int e = int'((longint'(r) * longint'(info.h)) % longint'(2 << info.logn));
        return $sformatf("word %0d coefficient %0d (e = %0d): got %08h, expected %08h", word, r,
                         e, coef(got, j), coef(want, j));
      end
    end
    return $sformatf("word %0d: got %h, expected %h", word, got, want);
  endfunction

  // passes accepted and not yet done, oldest first
  pass_t outstanding[$];
  pass_t offered;
  int accept_count = 0;
  int done_count = 0;
  longint last_read_grant = -10;
  longint last_grant = -10;
  longint abort_rise = 0;
  logic abort_seen = 1'b0;
  longint pass_cycles[int];

  function automatic bit uses(pass_t info, int slot);
    return info.src == slot || info.dst == slot;
  endfunction

  // pass monitor
  logic in_reset = 1'b1;
  longint progress = 0;
  bit trace = 1'b0;

  always @(posedge clk) begin
    if (rst_n && in_reset) begin
      if (!idle) fail("not idle in the first cycle after reset");
      else passed++;
    end
    in_reset <= !rst_n;
    if (rst_n) begin
      int slot;
      int word;
      int owner;

      // acceptance
      if (pass_valid && pass_ready) begin
        if (abort) begin
          fail("pass accepted while abort is high");
        end else begin
          offered.accepted = cycle;
          outstanding.push_back(offered);
          if (trace) $display("cycle %0d: accepted %s", cycle, describe(offered));
          accept_count++;
          last_progress = cycle;
        end
      end

      // scratchpad grants, each word of a pass read and written once
      if (sp_req_valid && sp_req_ready) begin
        last_grant = cycle;
        slot  = int'(sp_req_slot);
        word  = int'(sp_req_word);
        owner = -1;
        last_progress = cycle;
        if (sp_req_write) begin
          foreach (outstanding[i]) begin
            if (owner < 0 && outstanding[i].dst == slot && word < outstanding[i].words &&
                !outstanding[i].write_seen[word])
              owner = i;
          end
          if (owner < 0) begin
            fail($sformatf("write of slot %0d word %0d that no pass owns", slot, word));
          end else begin
            outstanding[owner].write_seen[word] = 1'b1;
            outstanding[owner].writes++;
            outstanding[owner].last_write = cycle;
            if (sp_req_wdata !== expect_mem[slot][word])
              fail($sformatf("%s, write of %s", describe(outstanding[owner]),
                             word_diff(outstanding[owner], word, sp_req_wdata,
                                       expect_mem[slot][word])));
          end
        end else begin
          foreach (outstanding[i]) begin
            if (owner < 0 && outstanding[i].src == slot && word < outstanding[i].words &&
                !outstanding[i].read_seen[word])
              owner = i;
          end
          if (owner < 0) begin
            fail($sformatf("read of slot %0d word %0d that no pass owns", slot, word));
          end else begin
            outstanding[owner].read_seen[word] = 1'b1;
            outstanding[owner].reads++;
          end
          last_read_grant = cycle;
        end
      end

      // completion in acceptance order, one cycle after the last write
      if (pass_done) begin
        last_progress = cycle;
        if (abort) begin
          fail("pass_done while abort is high");
        end else if (outstanding.size() == 0 || outstanding[0].aborted) begin
          fail("pass_done without a running pass");
        end else begin
          pass_t info;
          int bad;
          bad  = 0;
          info = outstanding.pop_front();
          done_count++;
          if (trace) $display("cycle %0d: done %s", cycle, describe(info));
          if (info.writes != info.words || info.reads != info.words)
            fail($sformatf("%s done after %0d reads and %0d writes of %0d words", describe(info),
                           info.reads, info.writes, info.words));
          else if (cycle - info.last_write != 1)
            fail($sformatf("%s done %0d cycles after its last write", describe(info),
                           cycle - info.last_write));
          for (int w = 0; w < info.words; w++) begin
            if (bad == 0 && spad.mem[info.dst][w] !== expect_mem[info.dst][w]) begin
              bad++;
              fail($sformatf("%s, slot image %s", describe(info),
                             word_diff(info, w, spad.mem[info.dst][w],
                                       expect_mem[info.dst][w])));
            end
          end
          if (bad == 0) passed++;
          if (!pass_cycles.exists(info.line)) pass_cycles[info.line] = cycle - info.accepted;
        end
      end

      // idle means no pass and no request outstanding
      if (idle) begin
        if (sp_req_valid) fail("scratchpad request while idle");
        if (last_read_grant >= cycle - 2)
          fail($sformatf("idle with a read in flight, granted in cycle %0d", last_read_grant));
        foreach (outstanding[i]) begin
          if (!outstanding[i].aborted && outstanding[i].accepted < cycle)
            fail($sformatf("idle with %s running", describe(outstanding[i])));
        end
      end

      // idle at most four cycles after the abort or the last grant
      if (abort) begin
        foreach (outstanding[i]) outstanding[i].aborted = 1'b1;
        if (!abort_seen) abort_rise = cycle;
        if (!idle && cycle > (last_grant > abort_rise ? last_grant : abort_rise) + 4)
          fail($sformatf("not idle %0d cycles into the abort, last grant in cycle %0d",
                         cycle - abort_rise, last_grant));
      end
      abort_seen <= abort;

      if (spad.errors != 0) begin
        failed += spad.errors;
        spad.errors = 0;
        if (!keep_going) begin
          summary();
          $finish;
        end
      end

      if (cycle - last_progress > STALL_LIMIT) begin
        $display("no progress for %0d cycles: %0d passes outstanding, abort %0b, idle %0b",
                 STALL_LIMIT, outstanding.size(), abort, idle);
        keep_going = 1'b0;
        fail("cycle watchdog");
      end
    end
    cycle <= cycle + 1;
  end

  // Galois monitor: g and h at done, and held until the next start
  logic [255:0] galois_case;
  bit galois_busy = 1'b0;
  bit galois_hold = 1'b0;
  longint galois_started;
  longint galois_latency_max = 0;
  longint galois_latency_sum = 0;
  int galois_done_count = 0;
  logic [LOGN_MAX:0] held_g;
  logic [LOGN_MAX:0] held_h;

  always @(posedge clk) begin
    if (rst_n) begin
      if (galois_hold && (galois_g !== held_g || galois_h !== held_h))
        fail($sformatf("g and h changed from %0d, %0d to %0d, %0d before the next start",
                       held_g, held_h, galois_g, galois_h));
      if (galois_done) begin
        if (!galois_busy) begin
          fail("Galois done without a start");
        end else begin
          longint latency;
          int unsigned want_g;
          int unsigned want_h;
          latency = cycle - galois_started;
          want_g = field(galois_case, 3);
          want_h = field(galois_case, 4);
          if (LOGN_MAX == 14 && latency > (field(galois_case, 0) == OP_ROTATE ? 21 : 7))
            fail($sformatf("Galois done %0d cycles after start for opcode %0d", latency,
                           field(galois_case, 0)));
          galois_busy = 1'b0;
          galois_done_count++;
          last_progress = cycle;
          galois_latency_sum += latency;
          if (latency > galois_latency_max) galois_latency_max = latency;
          if (int'(galois_g) != int'(want_g) || int'(galois_h) != int'(want_h))
            fail($sformatf("opcode %0d arg %0d (%08h) log2 N %0d: got g %0d h %0d, expected g %0d h %0d",
                           field(galois_case, 0), int'(field(galois_case, 1)),
                           field(galois_case, 1), field(galois_case, 2), galois_g, galois_h,
                           want_g, want_h));
          else passed++;
          galois_hold = 1'b1;
          held_g = galois_g;
          held_h = galois_h;
        end
      end
      if (galois_start) begin
        galois_busy = 1'b1;
        galois_hold = 1'b0;
        galois_started = cycle;
      end
      if (galois_busy && cycle - galois_started > GALOIS_LIMIT) begin
        keep_going = 1'b0;
        fail($sformatf("no Galois done within %0d cycles", GALOIS_LIMIT));
      end
    end
  end

  always @(posedge clk) begin
    if (progress != 0 && cycle % progress == 0)
      $display("cycle %0d: %0d passes done, %0d Galois cases done", cycle, done_count,
               galois_done_count);
  end

  // drivers, on the falling edge

  task automatic clock(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic garbage_pass_fields();
    pass_src_slot = 4'(rnd());
    pass_dst_slot = 4'(rnd());
    pass_logn = 5'(rnd());
    pass_p = rnd();
    pass_h = (LOGN_MAX + 1)'(rnd());
  endtask

  task automatic drive_pass(pass_t info);
    offered = info;
    pass_src_slot = 4'(info.src);
    pass_dst_slot = 4'(info.dst);
    pass_logn = 5'(info.logn);
    pass_p = info.p;
    pass_h = (LOGN_MAX + 1)'(info.h);
    pass_valid = 1'b1;
  endtask

  task automatic offer(pass_t info);
    int accepts = accept_count;
    drive_pass(info);
    while (accept_count == accepts) @(negedge clk);
    pass_valid = 1'b0;
    garbage_pass_fields();
  endtask

  task automatic wait_all_done();
    while (outstanding.size() != 0) @(negedge clk);
  endtask

  task automatic wait_idle(string what);
    int waited = 0;
    while (!idle) begin
      @(negedge clk);
      waited++;
      if (waited > IDLE_LIMIT) begin
        fail($sformatf("no idle %s", what));
        return;
      end
    end
  endtask

  task automatic ready_mode(int mode);
    case (mode)
      0: begin
        spad.ready_percent = 100;
        spad.stall_percent = 0;
      end
      1: begin
        spad.ready_percent = 85;
        spad.stall_percent = 0;
      end
      2: begin
        spad.ready_percent = 50;
        spad.stall_percent = 2;
        spad.stall_max = 20;
      end
      default: begin
        spad.ready_percent = 25;
        spad.stall_percent = 3;
        spad.stall_max = 60;
      end
    endcase
  endtask

  function automatic bit conflicts(pass_t info);
    foreach (outstanding[i]) begin
      if (uses(outstanding[i], info.src) || uses(outstanding[i], info.dst)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Source data (random, or the sample limb), the destination snapshot, and
  // the expected destination image.
  task automatic prepare(pass_t info, bit fill);
    if (info.limb != NO_LIMB) begin
      for (int w = 0; w < info.words; w++) begin
        spad.mem[info.src][w] = limb_vec[info.limb+w];
        expect_mem[info.src][w] = limb_vec[info.limb+w];
      end
    end else if (fill) begin
      for (int w = 0; w < info.words; w++) begin
        logic [255:0] word;
        for (int j = 0; j < 8; j++) word[j*32+:32] = residue(info.p);
        spad.mem[info.src][w] = word;
        expect_mem[info.src][w] = word;
      end
    end
    for (int w = 0; w < info.words; w++) snapshot[w] = expect_mem[info.dst][w];
    automorphism(info.src, info.dst, info.logn, info.p, info.h);

    // the bench's own automorphism against the model's
    if (info.limb != NO_LIMB) begin
      int bad = 0;
      for (int w = 0; w < info.words; w++) begin
        if (bad == 0 && expect_mem[info.dst][w] !== limb_vec[info.limb+info.words+w]) begin
          bad++;
          fail($sformatf("%s: the bench and the model differ, %s", describe(info),
                         word_diff(info, w, expect_mem[info.dst][w],
                                   limb_vec[info.limb+info.words+w])));
        end
      end
      if (bad == 0) passed++;
    end
  endtask

  // put the destination back after an abort or a reset
  task automatic restore(pass_t info);
    for (int w = 0; w < info.words; w++) begin
      spad.mem[info.dst][w] = snapshot[w];
      expect_mem[info.dst][w] = snapshot[w];
    end
  endtask

  task automatic wait_grants(pass_t info, bit writes);
    while (outstanding.size() == 0 ||
           (writes ? outstanding[0].writes : outstanding[0].reads) < info.count)
      @(negedge clk);
  endtask

  int abort_counts[8];
  int second_taken = 0;

  task automatic abort_case(pass_t info);
    bit hold_valid;
    abort_counts[info.abort_case]++;
    offer(info);
    case (info.abort_case)
      ABORT_FILL: wait_grants(info, 1'b0);
      ABORT_DRAIN: wait_grants(info, 1'b1);
      ABORT_SECOND: begin
        // the same pass again behind it, dropped with it if taken
        drive_pass(info);
        clock(1 + int'(rnd() % 4));
      end
      default: clock(info.count);
    endcase

    abort = 1'b1;
    if (outstanding.size() > 1) second_taken++;
    hold_valid = chance(50);
    if (hold_valid) drive_pass(info);
    else pass_valid = 1'b0;
    clock(1);
    wait_idle("after abort");
    clock(int'(rnd() % 5));
    pass_valid = 1'b0;
    garbage_pass_fields();
    clock(1);
    abort = 1'b0;
    outstanding.delete();
    passed++;

    // the clean pass, offered in the first cycle after the abort
    restore(info);
    prepare(info, 1'b0);
    offer(info);
  endtask

  task automatic reset_case(pass_t info);
    abort_counts[info.abort_case]++;
    offer(info);
    wait_grants(info, info.abort_case == RESET_DRAIN);
    rst_n = 1'b0;
    outstanding.delete();
    last_read_grant = -10;
    clock(2 + int'(rnd() % 3));
    restore(info);
    prepare(info, 1'b0);
    rst_n = 1'b1;
    offer(info);
  endtask

  task automatic idle_abort();
    abort_counts[ABORT_IDLE]++;
    wait_all_done();
    clock(2);
    abort = 1'b1;
    clock(1 + int'(rnd() % 4));
    if (!idle) fail("not idle under abort with nothing to do");
    else passed++;
    abort = 1'b0;
    clock(1);
  endtask

  task automatic run_passes(int count);
    for (int k = 1; k <= count; k++) begin
      pass_t info;
      info = decode(k);
      if (info.logn < LOGN_MIN || info.logn > LOGN_MAX) begin
        fail($sformatf("pass %0d: log2 N %0d is outside this build", k, info.logn));
        continue;
      end
      if (info.abort_case == ABORT_IDLE) idle_abort();
      if (!info.flags[BACK_TO_BACK] || info.flags[MEASURE] || info.abort_case != NO_ABORT) begin
        wait_all_done();
        clock(int'(rnd() % 4));
      end
      while (conflicts(info)) @(negedge clk);
      ready_mode(info.flags[MEASURE] ? 0 : (info.flags >> 8) & 3);
      prepare(info, info.flags[FILL]);

      case (info.abort_case)
        ABORT_FILL, ABORT_DRAIN, ABORT_ACCEPTED, ABORT_SECOND: abort_case(info);
        RESET_DRAIN, RESET_FILL: reset_case(info);
        default: offer(info);
      endcase

      if (info.flags[MEASURE]) wait_all_done();
    end
    wait_all_done();
    clock(2);
    if (!idle) fail("not idle after the last pass");
  endtask

  task automatic run_galois(int count);
    for (int k = 0; k < count; k++) begin
      int dones = galois_done_count;
      logic [255:0] v = galois_vec[k];
      repeat (field(v, 5)) begin
        galois_opcode = 8'(rnd());
        galois_arg = rnd();
        galois_logn = 5'(rnd());
        @(negedge clk);
      end
      galois_case = v;
      galois_opcode = 8'(field(v, 0));
      galois_arg = field(v, 1);
      galois_logn = 5'(field(v, 2));
      galois_start = 1'b1;
      @(negedge clk);
      galois_start = 1'b0;
      while (galois_done_count == dones) @(negedge clk);
      galois_opcode = 8'(rnd());
      galois_arg = rnd();
      galois_logn = 5'(rnd());
    end
  endtask

  // full image at the end, every slot and the words past each pass
  task automatic check_image();
    int bad = 0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int w = 0; w < SLOT_WORDS; w++) begin
        if (bad == 0 && spad.mem[s][w] !== expect_mem[s][w]) begin
          bad++;
          fail($sformatf("final image, slot %0d word %0d: got %h, expected %h", s, w,
                         spad.mem[s][w], expect_mem[s][w]));
        end
      end
    end
    if (bad == 0) passed++;
  endtask

  task automatic report_rates(int count);
    for (int k = 1; k <= count; k++) begin
      pass_t info;
      int limit;
      info = decode(k);
      if (!info.flags[MEASURE] || info.abort_case != NO_ABORT) continue;
      if (!pass_cycles.exists(k)) continue;
      limit = (1 << info.logn) / 4 + RATE_SLACK;
      $display("rate log2 N %0d g %0d: %0d cycles from acceptance to pass_done, limit %0d",
               info.logn, info.g, pass_cycles[k], limit);
      if (pass_cycles[k] > limit)
        fail($sformatf("%s took %0d cycles, limit %0d", describe(info), pass_cycles[k], limit));
      else passed++;
    end
  endtask

  initial begin
    string vectors;
    int passes;
    int galois_count;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    keep_going = $test$plusargs("keep_going");
    void'($value$plusargs("progress=%d", progress));
    trace = $test$plusargs("trace");
    rng = seed * 64'h9E3779B97F4A7C15 + 64'd31337;
    for (int k = 0; k < 8; k++) void'(rnd());
    spad.seed(seed);
    $readmemh({vectors, "/passes.hex"}, pass_vec);
    $readmemh({vectors, "/limbs.hex"}, limb_vec);
    $readmemh({vectors, "/galois.hex"}, galois_vec);
    foreach (abort_counts[i]) abort_counts[i] = 0;
    passes = int'(field(pass_vec[0], 0));
    galois_count = int'(field(pass_vec[0], 1));
    if (passes == 0 || galois_count == 0) begin
      fail("no vectors");
      summary();
      $finish;
    end

    $display("seed %0d LOGN_MAX %0d: %0d passes, %0d Galois cases", seed, LOGN_MAX, passes,
             galois_count);

    // scratchpad starts with random words, so that untouched words are checked too
    for (int s = 0; s < SLOTS; s++) begin
      for (int w = 0; w < SLOT_WORDS; w++) begin
        logic [255:0] word;
        for (int j = 0; j < 8; j++) word[j*32+:32] = rnd();
        spad.mem[s][w] = word;
        expect_mem[s][w] = word;
      end
    end

    pass_valid = 1'b0;
    abort = 1'b0;
    garbage_pass_fields();
    galois_start = 1'b0;
    galois_opcode = '0;
    galois_arg = '0;
    galois_logn = '0;
    clock(5);
    rst_n = 1'b1;
    clock(1);

    run_galois(galois_count);
    $display("Galois: %0d cases, latency %0d cycles at most, %0.1f on average", galois_count,
             galois_latency_max, real'(galois_latency_sum) / real'(galois_count));

    run_passes(passes);
    check_image();
    report_rates(passes);
    $display("aborts: %0d in a fill, %0d in a drain, %0d just after acceptance, %0d with a second pass (taken %0d times), %0d while idle",
             abort_counts[ABORT_FILL], abort_counts[ABORT_DRAIN], abort_counts[ABORT_ACCEPTED],
             abort_counts[ABORT_SECOND], second_taken, abort_counts[ABORT_IDLE]);
    $display("resets: %0d in a drain, %0d in a fill", abort_counts[RESET_DRAIN],
             abort_counts[RESET_FILL]);
    $display("%0d coefficients negated, %0d of them zero and %0d of them p - 1", negated,
             negated_zeros, negated_tops);
    if (negated_zeros == 0 || negated_tops == 0) fail("no zero or no p - 1 under negation");

    $display("seed %0d LOGN_MAX %0d: %0d passes done, %0d Galois cases, %0d cycles", seed,
             LOGN_MAX, done_count, galois_count, cycle);
    summary();
    $finish;
  end

endmodule
