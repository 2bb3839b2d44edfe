// Unit testbench of sm_ntt with a scratchpad model of the NTT port.
`timescale 1ns / 1ps

module tb_ntt #(
    parameter LOGN_MAX = 14,
    parameter BUTTERFLIES = 16,
    parameter SEED = 1,
    parameter string VECTORS = "."
);

  localparam L_MAX = 8;
  localparam AXI_ADDR_W = 40;
  localparam LANES = BUTTERFLIES / 4;
  localparam WIDX_W = LOGN_MAX - 3;
  localparam SLOT_WORDS = 1 << WIDX_W;
  localparam NMAX = 1 << LOGN_MAX;
  localparam SLOTS = 16;
  localparam MAX_PASSES = 128;
  localparam PASS_FIELDS = 8;
  localparam RD_LAT = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT
  logic                    pass_valid;
  logic                    pass_ready;
  logic [             3:0] pass_slot;
  logic                    pass_inverse;
  logic [             4:0] pass_logn;
  logic [            31:0] pass_p;
  logic [            31:0] pass_mu;
  logic [            31:0] pass_root;
  logic [            31:0] pass_n_inv;
  logic                    pass_done;
  logic                    abort;
  logic                    idle;
  logic                    spad_own;
  logic [             3:0] spad_slot;
  logic [       LANES-1:0] spad_rd_en;
  logic [       LANES-1:0] spad_rd_alt;
  logic [LANES*WIDX_W-1:0] spad_rd_word;
  logic [   LANES*256-1:0] spad_rd_data;
  logic [       LANES-1:0] spad_wr_en;
  logic [       LANES-1:0] spad_wr_alt;
  logic [LANES*WIDX_W-1:0] spad_wr_word;
  logic [   LANES*256-1:0] spad_wr_data;

  sm_ntt #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_valid  (pass_valid),
      .pass_ready  (pass_ready),
      .pass_slot   (pass_slot),
      .pass_inverse(pass_inverse),
      .pass_logn   (pass_logn),
      .pass_p      (pass_p),
      .pass_mu     (pass_mu),
      .pass_root   (pass_root),
      .pass_n_inv  (pass_n_inv),
      .pass_done   (pass_done),
      .abort       (abort),
      .idle        (idle),
      .spad_own    (spad_own),
      .spad_slot   (spad_slot),
      .spad_rd_en  (spad_rd_en),
      .spad_rd_alt (spad_rd_alt),
      .spad_rd_word(spad_rd_word),
      .spad_rd_data(spad_rd_data),
      .spad_wr_en  (spad_wr_en),
      .spad_wr_alt (spad_wr_alt),
      .spad_wr_word(spad_wr_word),
      .spad_wr_data(spad_wr_data)
  );

  // vectors
  logic [31:0] pass_mem[0:MAX_PASSES*PASS_FIELDS-1];
  logic [31:0] init_mem[0:SLOTS*NMAX-1];
  logic [31:0] expect_mem[0:MAX_PASSES*NMAX-1];
  logic [31:0] final_mem[0:SLOTS*NMAX-1];
  int passes;
  int check_mask;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    failed++;
    if (failed < 40) $display("[%0d] FAIL %s", cycle, what);
  endtask

  // scratchpad model
  logic [255:0] spad[0:SLOTS*SLOT_WORDS-1];

  function automatic logic [1:0] bank_of(input logic [WIDX_W-1:0] word);
    logic [1:0] b;
    b = 2'b00;
    for (int d = 0; d < WIDX_W; d += 2) b ^= 2'((word >> d) & 3);
    return b;
  endfunction

  function automatic int slot_index(input logic [3:0] slot, input logic alt);
    return alt ? (14 + slot[0]) : slot;
  endfunction

  logic [    LANES-1:0] s1_rd_en = '0;
  int                   s1_rd_addr    [LANES];
  logic [    LANES-1:0] s1_wr_en = '0;
  int                   s1_wr_addr    [LANES];
  logic [        255:0] s1_wr_data    [LANES];
  logic [        255:0] s2_rd_data    [LANES];
  logic [LANES*256-1:0] rd_out;
  assign spad_rd_data = rd_out;

  int conflicts = 0;
  int own_errors = 0;

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) rd_out[l*256+:256] <= s2_rd_data[l];
    for (int l = 0; l < LANES; l++) begin
      if (rst_n && s1_wr_en[l]) spad[s1_wr_addr[l]] <= s1_wr_data[l];
      if (rst_n && s1_rd_en[l]) s2_rd_data[l] <= spad[s1_rd_addr[l]];
    end
    for (int l = 0; l < LANES; l++) begin
      logic [WIDX_W-1:0] rw;
      logic [WIDX_W-1:0] ww;
      rw = spad_rd_word[l*WIDX_W+:WIDX_W];
      ww = spad_wr_word[l*WIDX_W+:WIDX_W];
      s1_rd_en[l]   <= rst_n && spad_rd_en[l];
      s1_wr_en[l]   <= rst_n && spad_wr_en[l];
      s1_rd_addr[l] <= slot_index(spad_slot, spad_rd_alt[l]) * SLOT_WORDS + int'(rw);
      s1_wr_addr[l] <= slot_index(spad_slot, spad_wr_alt[l]) * SLOT_WORDS + int'(ww);
      s1_wr_data[l] <= spad_wr_data[l*256+:256];
    end
  end

  // bank and ownership rules, checked on every issued request
  always @(posedge clk) begin
    if (rst_n) begin
      int used[int];
      used.delete();
      for (int l = 0; l < LANES; l++) begin
        int key;
        if (spad_rd_en[l]) begin
          key = (spad_rd_alt[l] ? 7 : spad_slot / 2) * 4 + bank_of(spad_rd_word[l*WIDX_W+:WIDX_W]);
          if (used.exists(key)) begin
            conflicts++;
            if (conflicts < 5) $display("[%0d] bank conflict on read lane %0d", cycle, l);
          end
          used[key] = 1;
        end
        if (spad_wr_en[l]) begin
          key = (spad_wr_alt[l] ? 7 : spad_slot / 2) * 4 + bank_of(spad_wr_word[l*WIDX_W+:WIDX_W]);
          if (used.exists(key)) begin
            conflicts++;
            if (conflicts < 5) $display("[%0d] bank conflict on write lane %0d", cycle, l);
          end
          used[key] = 1;
        end
      end
      if ((|spad_rd_en || |spad_wr_en) && (!spad_own || spad_slot >= 14)) own_errors++;
      if ((|spad_rd_en || |spad_wr_en) && idle) own_errors++;
    end
  end

  // port trace for debugging, +trace_from=N +trace_to=M
  longint trace_from = -1;
  longint trace_to = -1;
  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end
  always @(posedge clk) begin
    if (cycle >= trace_from && cycle <= trace_to) begin
      string line;
      line = $sformatf("[%0d] own %0d slot %0d", cycle, spad_own, spad_slot);
      for (int l = 0; l < LANES; l++) begin
        if (spad_rd_en[l])
          line = {
            line, $sformatf(" R%0d:%0d/%0d", l, spad_rd_alt[l], spad_rd_word[l*WIDX_W+:WIDX_W])
          };
        if (spad_wr_en[l])
          line = {
            line, $sformatf(" W%0d:%0d/%0d", l, spad_wr_alt[l], spad_wr_word[l*WIDX_W+:WIDX_W])
          };
      end
      if (pass_done) line = {line, " DONE"};
      $display("%s", line);
    end
  end

  // scratchpad dump for debugging, +dump_at=N writes spad.hex
  longint dump_at = -1;
  initial void'($value$plusargs("dump_at=%d", dump_at));
  always @(posedge clk) begin
    if (cycle == dump_at) begin
      int fd;
      fd = $fopen("spad.hex", "w");
      for (int a = 0; a < SLOTS * SLOT_WORDS; a++) $fdisplay(fd, "%064h", spad[a]);
      $fclose(fd);
    end
  end

  task automatic load_spad();
    for (int s = 0; s < SLOTS; s++) begin
      for (int w = 0; w < SLOT_WORDS; w++) begin
        logic [255:0] word;
        for (int c = 0; c < 8; c++) word[c*32+:32] = init_mem[s*NMAX+w*8+c];
        spad[s*SLOT_WORDS+w] = word;
      end
    end
  endtask

  function automatic int compare_slot(input int slot, input int base, input bit use_final);
    int bad;
    bad = 0;
    for (int w = 0; w < SLOT_WORDS; w++) begin
      for (int c = 0; c < 8; c++) begin
        logic [31:0] got;
        logic [31:0] want;
        got  = spad[slot*SLOT_WORDS+w][c*32+:32];
        want = use_final ? final_mem[base+w*8+c] : expect_mem[base+w*8+c];
        if (got !== want) begin
          if (bad < 4)
            $display("  slot %0d coef %0d: got %08h want %08h", slot, w * 8 + c, got, want);
          bad++;
        end
      end
    end
    return bad;
  endfunction

  // pass bookkeeping
  int     expect_queue    [         $];
  longint accept_cycle    [MAX_PASSES];
  longint done_cycle      [MAX_PASSES];
  int     done_count = 0;
  int     outstanding = 0;
  int     stray_done = 0;
  bit     in_abort = 0;

  // A pass_done inside an abort scenario is legal only before abort rises,
  // for the pass that was running; those slots are not compared.
  always @(posedge clk) begin
    if (rst_n && pass_done) begin
      if (in_abort) begin
        if (abort) stray_done++;
      end else if (expect_queue.size() == 0) begin
        stray_done++;
      end else begin
        int k;
        k = expect_queue.pop_front();
        done_cycle[k] = cycle;
        outstanding--;
        fork
          begin
            int bad;
            int slot;
            @(posedge clk);
            slot = pass_mem[k*PASS_FIELDS];
            bad  = compare_slot(slot, k * NMAX, 0);
            if (bad == 0) passed++;
            else
              fail($sformatf(
                   "pass %0d (slot %0d, %s, log2 N %0d): %0d coefficients differ",
                   k,
                   slot,
                   pass_mem[k*PASS_FIELDS+1] ? "inverse" : "forward",
                   pass_mem[k*PASS_FIELDS+2],
                   bad
                   ));
            done_count++;
          end
        join_none
      end
    end
  end

  // stimulus is driven and the handshake sampled at the falling edge
  task automatic send_pass(input int k);
    @(negedge clk);
    pass_slot = 4'(pass_mem[k*PASS_FIELDS+0]);
    pass_inverse = pass_mem[k*PASS_FIELDS+1][0];
    pass_logn = 5'(pass_mem[k*PASS_FIELDS+2]);
    pass_p = pass_mem[k*PASS_FIELDS+3];
    pass_mu = pass_mem[k*PASS_FIELDS+4];
    pass_root = pass_mem[k*PASS_FIELDS+5];
    pass_n_inv = pass_mem[k*PASS_FIELDS+6];
    pass_valid = 1'b1;
    while (!pass_ready) @(negedge clk);
    @(posedge clk);
    accept_cycle[k] = cycle;
    @(negedge clk);
    pass_valid = 1'b0;
    pass_slot = 4'($urandom);
    pass_logn = 5'($urandom);
    pass_p = $urandom;
  endtask

  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    @(negedge clk);
    while (!(idle && outstanding == 0 && done_count == passes_checked())) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        fail("timeout waiting for idle");
        return;
      end
    end
  endtask

  int sent_checked = 0;
  function automatic int passes_checked();
    return sent_checked;
  endfunction

  initial begin
    string path;
    int fd;
    int dummy;
    void'($urandom(SEED));
    path = {VECTORS, "/count.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    dummy = $fscanf(fd, "%d %d", passes, check_mask);
    $fclose(fd);
    $readmemh({VECTORS, "/passes.mem"}, pass_mem);
    $readmemh({VECTORS, "/init.mem"}, init_mem);
    $readmemh({VECTORS, "/expect.mem"}, expect_mem);
    $readmemh({VECTORS, "/final.mem"}, final_mem);
    load_spad();

    pass_valid = 1'b0;
    abort = 1'b0;
    pass_slot = 4'd0;
    pass_inverse = 1'b0;
    pass_logn = 5'd0;
    pass_p = 32'd0;
    pass_mu = 32'd0;
    pass_root = 32'd0;
    pass_n_inv = 32'd0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (!idle) fail("not idle after reset");

    for (int k = 0; k < passes; k++) begin
      if (pass_mem[k*PASS_FIELDS+7] != 0) begin
        int wait_cycles;
        bit second;
        wait_idle(200000);
        in_abort = 1;
        send_pass(k);
        // half of the time a second pass is taken in behind it first
        second = $urandom_range(0, 1);
        if (second) begin
          send_pass(k);
          wait_cycles = $urandom_range(0, 200);
        end else begin
          wait_cycles = 20 + $urandom_range(
              0, (pass_mem[k*PASS_FIELDS+2] << (pass_mem[k*PASS_FIELDS+2] - 1)) / BUTTERFLIES);
        end
        repeat (wait_cycles) @(negedge clk);
        abort = 1'b1;
        begin
          int n;
          n = 0;
          @(negedge clk);
          if (pass_ready) fail("pass_ready during abort");
          while (!idle) begin
            @(negedge clk);
            n++;
            if (pass_ready) fail("pass_ready during abort");
            if (n > 100) begin
              fail("no idle after abort");
              break;
            end
          end
          if (second)
            $display(
                "[%0d] abort %0d cycles after a second pass was taken, idle %0d cycles later",
                cycle,
                wait_cycles,
                n
            );
          else
            $display(
                "[%0d] abort %0d cycles after the pass was taken, idle %0d cycles later",
                cycle,
                wait_cycles,
                n
            );
        end
        repeat ($urandom_range(
            1, 20
        )) begin
          @(negedge clk);
          if (!idle || spad_own) fail("busy while aborted");
        end
        abort = 1'b0;
        @(negedge clk);
        in_abort = 0;
        passed++;
        continue;
      end
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 400)) @(negedge clk);
      expect_queue.push_back(k);
      outstanding++;
      sent_checked++;
      send_pass(k);
    end
    wait_idle(400000);

    // whole scratchpad against the model
    for (int s = 0; s < 14; s++) begin
      if (check_mask[s]) begin
        int bad;
        bad = compare_slot(s, s * NMAX, 1);
        if (bad == 0) passed++;
        else fail($sformatf("final slot %0d: %0d coefficients differ", s, bad));
      end
    end
    if (conflicts == 0) passed++;
    else fail($sformatf("%0d bank conflicts", conflicts));
    if (own_errors == 0) passed++;
    else fail($sformatf("%0d accesses without ownership", own_errors));
    if (stray_done == 0) passed++;
    else fail($sformatf("%0d unexpected pass_done", stray_done));

    // cycles per pass
    begin
      longint prev_done;
      real sum_ratio;
      int counted;
      prev_done = 0;
      sum_ratio = 0.0;
      counted   = 0;
      for (int k = 0; k < passes; k++) begin
        longint start;
        longint spent;
        int logn;
        longint ideal;
        if (pass_mem[k*PASS_FIELDS+7] != 0) continue;
        logn  = pass_mem[k*PASS_FIELDS+2];
        ideal = longint'(logn) * (longint'(1) << (logn - 1)) / BUTTERFLIES;
        start = (accept_cycle[k] > prev_done) ? accept_cycle[k] : prev_done;
        spent = done_cycle[k] - start;
        $display("pass %2d %s log2 N %0d: %0d cycles, ideal %0d (%.3f)%s", k,
                 pass_mem[k*PASS_FIELDS+1] ? "inverse" : "forward", logn, spent, ideal,
                 real'(spent) / real'(ideal), (start == prev_done) ? " back to back" : "");
        prev_done = done_cycle[k];
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit bench failed");
    $finish;
  end

  initial begin
    #(2 * 3000000);
    $display("global timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
