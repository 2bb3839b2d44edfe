// Unit testbench of sm_bconv with models of the scratchpad ports, the DMA
// transfer port, the constant RAM and the prime table.
module tb_bconv;

  parameter LOGN_MAX = 14;
  parameter L_MAX = 8;
  parameter BUTTERFLIES = 16;
  parameter AXI_ADDR_W = 40;
  parameter ROTATION = 0;

  localparam WIDX_W = LOGN_MAX - 3;
  localparam SLOT_WORDS = 1 << WIDX_W;
  localparam MEM_BASE = 'h10_0000;
  localparam MEM_WORDS = 1 << 18;
  localparam TIMEOUT = 2_000_000;
  localparam LANES = BUTTERFLIES / 4;
  localparam BANK_BUSY = 6;
  localparam ABORT_MIN = 3;
  localparam QUIET = 64;

  typedef struct {
    bit        write;
    bit [63:0] addr;
    int        words;
    int        slot;
    int        word;
    bit [7:0]  tag;
    longint    t_fill;
    longint    t_done;
    bit        filled;
  } xfer_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic                  pass_valid = 1'b0;
  logic                  pass_ready;
  logic [           2:0] pass_kind = '0;
  logic [           2:0] pass_digit = '0;
  logic [          12:0] pass_dir = '0;
  logic [           4:0] pass_logn = '0;
  logic [AXI_ADDR_W-1:0] pass_in_base = '0;
  logic [AXI_ADDR_W-1:0] pass_out_base = '0;
  logic                  pass_done;
  logic                  abort = 1'b0;
  logic                  idle;
  logic                  crd_valid;
  logic [          12:0] crd_addr;
  logic [          31:0] crd_data;
  logic [           4:0] tbl_entry;
  logic [          31:0] tbl_p;
  logic [          31:0] tbl_mu;
  logic [          31:0] tbl_half_p;
  logic                  x_valid;
  logic                  x_ready = 1'b0;
  logic                  x_write;
  logic [AXI_ADDR_W-1:0] x_addr;
  logic [  LOGN_MAX-3:0] x_words;
  logic [           3:0] x_slot;
  logic [  LOGN_MAX-4:0] x_word;
  logic [           7:0] x_tag;
  logic                  x_rd_done = 1'b0;
  logic [           7:0] x_rd_done_tag = '0;
  logic                  x_wr_done = 1'b0;
  logic [           7:0] x_wr_done_tag = '0;
  logic                  tin_req_valid;
  logic                  tin_req_ready;
  logic [           3:0] tin_req_slot;
  logic [  LOGN_MAX-4:0] tin_req_word;
  logic                  tin_rd_valid;
  logic [         255:0] tin_rd_data;
  logic                  tout_req_valid;
  logic                  tout_req_ready;
  logic [           3:0] tout_req_slot;
  logic [  LOGN_MAX-4:0] tout_req_word;
  logic [         255:0] tout_req_wdata;

  sm_bconv #(
    .LOGN_MAX   (LOGN_MAX),
    .L_MAX      (L_MAX),
    .BUTTERFLIES(BUTTERFLIES),
    .AXI_ADDR_W (AXI_ADDR_W),
    .ROTATION   (ROTATION)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .pass_valid    (pass_valid),
    .pass_ready    (pass_ready),
    .pass_kind     (pass_kind),
    .pass_digit    (pass_digit),
    .pass_dir      (pass_dir),
    .pass_logn     (pass_logn),
    .pass_in_base  (pass_in_base),
    .pass_out_base (pass_out_base),
    .pass_done     (pass_done),
    .abort         (abort),
    .idle          (idle),
    .crd_valid     (crd_valid),
    .crd_addr      (crd_addr),
    .crd_data      (crd_data),
    .tbl_entry     (tbl_entry),
    .tbl_p         (tbl_p),
    .tbl_mu        (tbl_mu),
    .tbl_half_p    (tbl_half_p),
    .x_valid       (x_valid),
    .x_ready       (x_ready),
    .x_write       (x_write),
    .x_addr        (x_addr),
    .x_words       (x_words),
    .x_slot        (x_slot),
    .x_word        (x_word),
    .x_tag         (x_tag),
    .x_rd_done     (x_rd_done),
    .x_rd_done_tag (x_rd_done_tag),
    .x_wr_done     (x_wr_done),
    .x_wr_done_tag (x_wr_done_tag),
    .tin_req_valid (tin_req_valid),
    .tin_req_ready (tin_req_ready),
    .tin_req_slot  (tin_req_slot),
    .tin_req_word  (tin_req_word),
    .tin_rd_valid  (tin_rd_valid),
    .tin_rd_data   (tin_rd_data),
    .tout_req_valid(tout_req_valid),
    .tout_req_ready(tout_req_ready),
    .tout_req_slot (tout_req_slot),
    .tout_req_word (tout_req_word),
    .tout_req_wdata(tout_req_wdata)
  );

  // images
  logic  [255:0] mem           [0:MEM_WORDS-1];
  logic  [255:0] exp_mem       [0:MEM_WORDS-1];
  logic  [ 31:0] cram          [       0:8191];
  logic  [ 31:0] ptab          [         0:95];
  logic  [255:0] spad          [          0:3] [0:SLOT_WORDS-1];

  string         vecdir;
  int            seed;
  int            errors = 0;
  int            passed = 0;
  int            failed = 0;

  // stall and latency settings
  int            tin_pct = 85;
  int            tout_pct = 70;
  int            x_pct = 50;
  int            lat_min = 10;
  int            lat_max = 400;

  // first and last tile read of the running pass
  longint        tin_first = -1;
  longint        tin_last = -1;
  int            tin_reads = 0;

  // pass window for the address checks
  longint win_in_lo, win_in_hi, win_out_lo, win_out_hi;
  int win_words;
  bit in_pass = 1'b0;
  int done_seen = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, msg);
  endtask

  // Stop at the first error, because a pass that failed can leave the
  // converter busy and the next pass would wait for it without end.
  always @(posedge clk) begin
    if (errors != 0 || failed != 0) begin
      $display("FAIL stopped at the first error");
      $display("%0d passed, %0d failed", passed, (failed == 0) ? 1 : failed);
      $finish;
    end
  end

  // constant RAM: data two cycles after the request
  logic [12:0] crd_addr_q;
  logic [31:0] crd_data_q;
  always @(posedge clk) begin
    if (crd_valid) crd_addr_q <= crd_addr;
    crd_data_q <= cram[crd_addr_q];
  end
  assign crd_data = crd_data_q;

  // prime table: entry one cycle after the index
  always @(posedge clk) begin
    tbl_p      <= ptab[3*tbl_entry];
    tbl_mu     <= ptab[3*tbl_entry+1];
    tbl_half_p <= ptab[3*tbl_entry+2];
  end

  // random ready, decided away from the clock edge; a busy bank grants nothing
  logic tin_rand = 1'b0;
  logic tout_rand = 1'b0;
  bit   tin_busy = 1'b0;
  bit   tout_busy = 1'b0;
  bit   banks_free = 1'b0;
  always @(negedge clk) begin
    tin_rand  <= ($urandom % 100) < tin_pct;
    tout_rand <= ($urandom % 100) < tout_pct;
    x_ready   <= ($urandom % 100) < x_pct;
  end
  assign tin_req_ready  = (tin_rand || banks_free) && !tin_busy;
  assign tout_req_ready = (tout_rand || banks_free) && !tout_busy;

  // A request that is not granted must be offered again unchanged, during an
  // abort as well.
  bit           tin_held = 1'b0;
  bit           tout_held = 1'b0;
  logic [  3:0] tin_held_slot;
  logic [ 10:0] tin_held_word;
  logic [  3:0] tout_held_slot;
  logic [ 10:0] tout_held_word;
  logic [255:0] tout_held_data;
  int           abort_held = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      tin_held  <= 1'b0;
      tout_held <= 1'b0;
    end else begin
      if (tin_held && !(tin_req_valid && tin_req_slot == tin_held_slot &&
                        11'(tin_req_word) == tin_held_word))
        fail("tile read withdrawn or changed before its grant");
      if (tout_held && !(tout_req_valid && tout_req_slot == tout_held_slot &&
                         11'(tout_req_word) == tout_held_word && tout_req_wdata == tout_held_data))
        fail("tile write withdrawn or changed before its grant");
      if (abort && ((tin_req_valid && !tin_req_ready) || (tout_req_valid && !tout_req_ready)))
        abort_held++;
      tin_held       <= tin_req_valid && !tin_req_ready;
      tin_held_slot  <= tin_req_slot;
      tin_held_word  <= 11'(tin_req_word);
      tout_held      <= tout_req_valid && !tout_req_ready;
      tout_held_slot <= tout_req_slot;
      tout_held_word <= 11'(tout_req_word);
      tout_held_data <= tout_req_wdata;
    end
  end

  // Scratchpad ports and DMA transfers share one process so that reads in a
  // cycle see the slot contents before the writes of that cycle.
  logic  [255:0] rd_pipe            [0:2];
  logic  [  2:0] rd_pipe_valid = '0;
  xfer_t         xq                 [  $];
  bit    [  7:0] rd_done_q          [  $];
  bit    [  7:0] wr_done_q          [  $];
  bit            drop_xfers = 1'b0;

  function automatic longint mem_index(input longint addr);
    return (addr - MEM_BASE) / 32;
  endfunction

  always @(posedge clk) begin
    xfer_t t;
    rd_pipe_valid <= rst_n ? {rd_pipe_valid[1:0], tin_req_valid && tin_req_ready} : '0;
    rd_pipe[1] <= rd_pipe[0];
    rd_pipe[2] <= rd_pipe[1];
    if (tin_req_valid && tin_req_ready) begin
      if (tin_req_slot != 4'd10 && tin_req_slot != 4'd11)
        fail($sformatf("tile read from slot %0d", tin_req_slot));
      if (!in_pass) fail("tile read outside a pass");
      rd_pipe[0] <= spad[tin_req_slot-10][tin_req_word];
    end
    if (!rst_n || drop_xfers) begin
      xq.delete();
      rd_done_q.delete();
      wr_done_q.delete();
      x_rd_done <= 1'b0;
      x_wr_done <= 1'b0;
    end else begin
      // write transfers read the slot when they complete
      for (int i = xq.size() - 1; i >= 0; i--) begin
        if (cycle >= xq[i].t_done && (xq[i].write || xq[i].filled)) begin
          if (xq[i].write) begin
            for (int w = 0; w < xq[i].words; w++)
            mem[mem_index(xq[i].addr)+w] = spad[xq[i].slot-10][xq[i].word+w];
            wr_done_q.push_back(xq[i].tag);
          end else begin
            rd_done_q.push_back(xq[i].tag);
          end
          xq.delete(i);
        end
      end
      if (tout_req_valid && tout_req_ready) begin
        if (tout_req_slot != 4'd12 && tout_req_slot != 4'd13)
          fail($sformatf("tile write to slot %0d", tout_req_slot));
        if (!in_pass) fail("tile write outside a pass");
        spad[tout_req_slot-10][tout_req_word] = tout_req_wdata;
      end
      // read transfers fill the slot at a random time before they complete
      for (int i = 0; i < xq.size(); i++) begin
        if (!xq[i].write && !xq[i].filled && cycle >= xq[i].t_fill) begin
          for (int w = 0; w < xq[i].words; w++)
          spad[xq[i].slot-10][xq[i].word+w] = mem[mem_index(xq[i].addr)+w];
          xq[i].filled = 1'b1;
        end
      end
      if (x_valid && x_ready) begin
        longint lo, hi;
        t.write  = x_write;
        t.addr   = 64'(x_addr);
        t.words  = int'(x_words);
        t.slot   = int'(x_slot);
        t.word   = int'(x_word);
        t.tag    = x_tag;
        t.t_done = cycle + lat_min + ($urandom % (lat_max - lat_min + 1));
        t.t_fill = cycle + 1 + ($urandom % (t.t_done - cycle));
        t.filled = 1'b0;
        lo = x_write ? win_out_lo : win_in_lo;
        hi = x_write ? win_out_hi : win_in_hi;
        if (!in_pass) fail("transfer outside a pass");
        if (t.words != win_words) fail($sformatf("transfer of %0d words", t.words));
        if (t.addr < lo || t.addr + 32 * t.words > hi)
          fail($sformatf(
               "%s transfer at %h outside %h..%h", x_write ? "write" : "read", t.addr, lo, hi));
        if (x_write ? (t.slot != 12 && t.slot != 13) : (t.slot != 10 && t.slot != 11))
          fail($sformatf("transfer with slot %0d", t.slot));
        if (t.word + t.words > SLOT_WORDS) fail("transfer past the slot end");
        xq.push_back(t);
      end
      // done pulses during abort are dropped, as sm_dma may do
      x_rd_done <= 1'b0;
      x_wr_done <= 1'b0;
      if (rd_done_q.size() > 0 && ($urandom % 4) != 0) begin
        x_rd_done     <= !abort;
        x_rd_done_tag <= rd_done_q.pop_front();
      end
      if (wr_done_q.size() > 0 && ($urandom % 4) != 0) begin
        x_wr_done     <= !abort;
        x_wr_done_tag <= wr_done_q.pop_front();
      end
    end
  end
  assign tin_rd_valid = rd_pipe_valid[2];
  assign tin_rd_data  = rd_pipe[2];

  wire dma_busy = (xq.size() != 0) || (rd_done_q.size() != 0) || (wr_done_q.size() != 0);

  always @(posedge clk) begin
    if (rst_n && pass_done) done_seen++;
  end

  always @(posedge clk) begin
    if (rst_n && tin_req_valid && tin_req_ready) begin
      if (tin_first < 0) tin_first = cycle;
      tin_last = cycle;
      tin_reads++;
    end
  end

  task automatic compare(input longint base, input int limbs, input int logn, output int bad);
    int words = (1 << logn) / 8;
    bad = 0;
    for (int m = 0; m < limbs; m++) begin
      for (int w = 0; w < words; w++) begin
        longint idx = mem_index(base + m * (4 << logn)) + w;
        if (mem[idx] !== exp_mem[idx]) begin
          bad++;
          if (bad <= 4)
            $display(
              "  limb %0d word %0d: got %h\n                    exp %h",
              m,
              w,
              mem[idx],
              exp_mem[idx]
            );
        end
      end
    end
  endtask

  // The converter takes one input limb of a group per cycle and drains two
  // outputs per cycle, so its own bound is N/LANES max(n, ceil(n'/2)) cycles.
  task automatic report_rate(input int kind, input int logn, input int n_in, input int n_out,
                             input longint total);
    longint ideal = longint'(1 << logn) / LANES * ((n_in > (n_out + 1) / 2) ? n_in : (n_out + 1) / 2);
    longint stream = tin_last - tin_first + 1;
    $display("RATE kind %0d logn %0d n_in %0d n_out %0d lat %0d..%0d: ideal %0d, pass %0d (%0.1f %%), stream %0d (%0.1f %%)",
             kind, logn, n_in, n_out, lat_min, lat_max, ideal, total, 100.0 * ideal / total,
             stream, 100.0 * ideal / stream);
  endtask

  // Drop a LIFT pass a set number of cycles after its last tile read, while
  // its last groups are still in the elements, with an abort of the three
  // cycles that sm_seq holds it at least (mode 3) or a one-cycle reset (mode 4).
  // The banks are free and the transfers are dropped at once, so that nothing
  // holds the abort longer.
  task automatic drop_late(input int kind, input int n_in, input int logn, input int delay,
                           input int mode, input longint start, input int err0);
    // one read per step of every group
    int reads = n_in * (1 << logn) / LANES;
    int held = 0;
    banks_free = 1'b1;
    while (tin_reads < reads && cycle - start < TIMEOUT) @(negedge clk);
    if (tin_reads < reads) fail("tile reads missing at the cycle watchdog");
    repeat (delay) @(negedge clk);

    if (mode == 3) begin
      abort <= 1'b1;
      drop_xfers = 1'b1;
      repeat (ABORT_MIN - 1) begin
        @(negedge clk);
        held++;
      end
      while (!idle && cycle - start < TIMEOUT) begin
        if (pass_ready) fail("pass_ready during abort");
        @(negedge clk);
        held++;
      end
      @(negedge clk);
      held++;
      abort      <= 1'b0;
      drop_xfers = 1'b0;
    end else begin
      rst_n <= 1'b0;
      @(negedge clk);
      held++;
      rst_n <= 1'b1;
    end

    // nothing of the dropped pass comes out afterwards
    repeat (QUIET) begin
      if (!idle) fail($sformatf("not idle after the %s", mode == 3 ? "abort" : "reset"));
      if (x_valid || crd_valid) fail("request of a dropped pass");
      @(negedge clk);
    end
    banks_free = 1'b0;
    if (done_seen != 0) fail("pass_done of a dropped pass");
    in_pass = 1'b0;
    if (errors == err0 && cycle - start < TIMEOUT) begin
      passed++;
      $display("PASS %s kind %0d for %0d cycles, %0d after the last tile read",
               mode == 3 ? "abort" : "reset", kind, held, delay);
    end else begin
      failed++;
      $display("FAIL %s kind %0d %0d after the last tile read", mode == 3 ? "abort" : "reset",
               kind, delay);
    end
  endtask

  task automatic run_pass(input int kind, input int digit, input int dir, input int logn,
                          input longint in_base, input longint out_base, input int n_in,
                          input int n_out, input int abort_at, input int abort_mode);
    longint start;
    int     bad;
    int     err0 = errors;
    int     lb = 4 << logn;
    win_in_lo  = in_base;
    win_in_hi  = in_base + n_in * lb;
    win_out_lo = out_base;
    win_out_hi = out_base + n_out * lb;
    win_words  = (1 << logn) / 256;
    done_seen  = 0;
    tin_first  = -1;
    tin_last   = -1;
    tin_reads  = 0;
    in_pass    = 1'b1;
    repeat ($urandom % 8) @(negedge clk);
    @(negedge clk);
    pass_valid    <= 1'b1;
    pass_kind     <= 3'(kind);
    pass_digit    <= 3'(digit);
    pass_dir      <= 13'(dir);
    pass_logn     <= 5'(logn);
    pass_in_base  <= AXI_ADDR_W'(in_base);
    pass_out_base <= AXI_ADDR_W'(out_base);
    start = cycle;
    while (!pass_ready && cycle - start < TIMEOUT) @(negedge clk);
    if (!pass_ready) fail("no pass_ready before the cycle watchdog");
    @(negedge clk);
    pass_valid <= 1'b0;
    pass_kind  <= 3'($urandom);
    start = cycle;
    if (abort_mode >= 3) begin
      drop_late(kind, n_in, logn, abort_at, abort_mode, start, err0);
      return;
    end
    if (abort_at > 0) begin
      repeat (abort_at) @(negedge clk);
      abort_held = 0;
      if (abort_mode != 0) begin
        // make the bank busy, wait for a request to be held against it, abort
        if (abort_mode == 1) tin_busy = 1'b1;
        else tout_busy = 1'b1;
        while (!(abort_mode == 1 ? tin_req_valid : tout_req_valid) && cycle - start < TIMEOUT)
          @(negedge clk);
        abort <= 1'b1;
        repeat (BANK_BUSY) begin
          @(negedge clk);
          if (idle) fail("idle while a request waits for its bank");
        end
        tin_busy  = 1'b0;
        tout_busy = 1'b0;
      end else begin
        abort <= 1'b1;
        @(negedge clk);
      end
      while (!(idle && !dma_busy) && cycle - start < TIMEOUT) begin
        if (pass_ready) fail("pass_ready during abort");
        @(negedge clk);
      end
      repeat (3) begin
        @(negedge clk);
        if (!idle) fail("idle dropped during abort");
      end
      abort <= 1'b0;
      @(negedge clk);
      if (done_seen != 0) fail("pass_done of an aborted pass");
      if (abort_mode != 0 && abort_held < BANK_BUSY)
        fail($sformatf("abort met a held request in %0d cycles only", abort_held));
      in_pass = 1'b0;
      if (errors == err0 && cycle - start < TIMEOUT) begin
        passed++;
        $display("PASS abort kind %0d mode %0d after %0d cycles, %0d held, idle at %0d", kind,
                 abort_mode, abort_at, abort_held, cycle - start);
      end else begin
        failed++;
        $display("FAIL abort kind %0d", kind);
      end
      return;
    end
    while (done_seen == 0 && cycle - start < TIMEOUT) @(negedge clk);
    @(negedge clk);
    if (done_seen != 1) fail($sformatf("%0d pass_done pulses", done_seen));
    if (!idle) fail("not idle after pass_done");
    while (dma_busy && cycle - start < TIMEOUT) @(negedge clk);
    if (dma_busy) fail("DMA still busy at the cycle watchdog");
    in_pass = 1'b0;
    compare(out_base, n_out, logn, bad);
    if (bad != 0) fail($sformatf("%0d output words differ", bad));
    if (errors == err0) begin
      passed++;
      $display("PASS kind %0d digit %0d n_in %0d n_out %0d in %0d cycles", kind, digit, n_in,
               n_out, cycle - start);
      report_rate(kind, logn, n_in, n_out, cycle - start);
    end else begin
      failed++;
      $display("FAIL kind %0d digit %0d n_in %0d n_out %0d", kind, digit, n_in, n_out);
    end
  endtask

  initial begin
    int fd, kind, digit, dir, logn, n_in, n_out, abort_at, abort_mode, code;
    longint in_base, out_base;
    if (!$value$plusargs("vec=%s", vecdir)) vecdir = "vec";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("tin=%d", tin_pct));
    void'($value$plusargs("tout=%d", tout_pct));
    void'($value$plusargs("xrdy=%d", x_pct));
    void'($value$plusargs("latmin=%d", lat_min));
    void'($value$plusargs("latmax=%d", lat_max));
    void'($urandom(seed));
    $readmemh({vecdir, "/const.hex"}, cram);
    $readmemh({vecdir, "/table.hex"}, ptab);
    $readmemh({vecdir, "/mem.hex"}, mem);
    $readmemh({vecdir, "/exp.hex"}, exp_mem);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (!idle) fail("not idle after reset");
    fd = $fopen({vecdir, "/passes.txt"}, "r");
    if (fd == 0) $fatal(1, "no pass list in %s", vecdir);
    while (!$feof(
      fd
    )) begin
      code = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h\n",
        kind,
        digit,
        dir,
        logn,
        in_base,
        out_base,
        n_in,
        n_out,
        abort_at,
        abort_mode
      );
      if (code != 10) break;
      run_pass(kind, digit, dir, logn, in_base, out_base, n_in, n_out, abort_at, abort_mode);
    end
    $fclose(fd);
    if (errors != 0 && failed == 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
