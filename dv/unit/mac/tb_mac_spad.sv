// sm_mac through the real sm_spad, with background reads and NTT ownership windows.
module tb_mac_spad;

  parameter int BUTTERFLIES = 16;
  parameter int LOGN_MAX = 14;
  parameter int L_MAX = 8;
  parameter int AXI_ADDR_W = 40;

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam int VEC_MAX = 1 << 18;
  localparam int STALL_LIMIT = 50000;
  localparam int LOAD_PORT = 0;
  localparam int READ_PORT = 1;
  localparam int NOISE_PORT = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // pass queue
  logic                        pass_valid;
  logic                        pass_ready;
  logic [                 1:0] pass_op;
  logic [                31:0] pass_slots;
  logic [                 1:0] pass_ndig;
  logic                        pass_acc_in;
  logic [                 4:0] pass_logn;
  logic [                31:0] pass_p;
  logic [                31:0] pass_mu;
  logic [                31:0] pass_half_p;
  logic [                31:0] pass_p_inv;
  logic                        pass_skip_c;
  logic                        pass_done;
  logic                        idle;

  // scratchpad clients
  logic [                 7:0] c_req_valid;
  logic [                 7:0] c_req_ready;
  logic [                 7:0] c_req_write;
  logic [             8*4-1:0] c_req_slot;
  logic [        8*WIDX_W-1:0] c_req_word;
  logic [           8*256-1:0] c_req_wdata;
  logic [                 7:0] c_rd_valid;
  logic [           8*256-1:0] c_rd_data;
  logic                        ntt_own;
  logic [                 3:0] ntt_slot;
  logic [       NTT_LANES-1:0] ntt_rd_en;
  logic [NTT_LANES*WIDX_W-1:0] ntt_rd_word;
  logic [   NTT_LANES*256-1:0] ntt_rd_data;

  // bench side of the client ports
  logic [                 7:0] bench_valid;
  logic [                 7:0] bench_write;
  logic [             8*4-1:0] bench_slot;
  logic [        8*WIDX_W-1:0] bench_word;
  logic [           8*256-1:0] bench_wdata;
  logic [                 3:0] mac_valid;
  logic [                 3:0] mac_write;
  logic [             4*4-1:0] mac_slot;
  logic [        4*WIDX_W-1:0] mac_word;
  logic [           4*256-1:0] mac_wdata;

  assign c_req_valid = {bench_valid[7:6], mac_valid, bench_valid[1:0]};
  assign c_req_write = {bench_write[7:6], mac_write, bench_write[1:0]};
  assign c_req_slot  = {bench_slot[8*4-1:6*4], mac_slot, bench_slot[2*4-1:0]};
  assign c_req_word  = {bench_word[8*WIDX_W-1:6*WIDX_W], mac_word, bench_word[2*WIDX_W-1:0]};
  assign c_req_wdata = {bench_wdata[8*256-1:6*256], mac_wdata, bench_wdata[2*256-1:0]};

  sm_spad #(
    .LOGN_MAX   (LOGN_MAX),
    .L_MAX      (L_MAX),
    .BUTTERFLIES(BUTTERFLIES),
    .AXI_ADDR_W (AXI_ADDR_W)
  ) u_spad (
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
    .ntt_rd_alt ({NTT_LANES{1'b0}}),
    .ntt_rd_word(ntt_rd_word),
    .ntt_rd_data(ntt_rd_data),
    .ntt_wr_en  ({NTT_LANES{1'b0}}),
    .ntt_wr_alt ({NTT_LANES{1'b0}}),
    .ntt_wr_word({(NTT_LANES * WIDX_W) {1'b0}}),
    .ntt_wr_data({(NTT_LANES * 256) {1'b0}})
  );

  sm_mac #(
    .LOGN_MAX   (LOGN_MAX),
    .L_MAX      (L_MAX),
    .BUTTERFLIES(BUTTERFLIES),
    .AXI_ADDR_W (AXI_ADDR_W)
  ) u_mac (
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
    .abort       (1'b0),
    .idle        (idle),
    .sp_req_valid(mac_valid),
    .sp_req_ready(c_req_ready[5:2]),
    .sp_req_write(mac_write),
    .sp_req_slot (mac_slot),
    .sp_req_word (mac_word),
    .sp_req_wdata(mac_wdata),
    .sp_rd_valid (c_rd_valid[5:2]),
    .sp_rd_data  (c_rd_data[2*256+:4*256])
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

  logic [255:0] vec[VEC_MAX];

  function automatic int unsigned field(int line, int index);
    return vec[line][index*32+:32];
  endfunction

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint last_progress = 0;
  int done_count = 0;
  longint mac_waits = 0;
  longint own_cycles = 0;

  task automatic fail(string what);
    failed++;
    if (failed <= 30) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  // request queues of the load and read ports, one request in flight each
  typedef struct {
    int slot;
    int word;
    logic [255:0] data;
  } request_t;

  request_t load_queue[$];
  request_t read_queue[$];
  request_t read_wait[$];
  logic [255:0] readback[SLOTS][SLOT_WORDS];
  int noise_rate;

  always @(posedge clk) begin
    if (!rst_n) begin
      bench_valid <= '0;
      bench_write <= '0;
      ntt_own <= 1'b0;
      ntt_rd_en <= '0;
    end else begin
      request_t item;

      // load port: writes
      if (bench_valid[LOAD_PORT] && c_req_ready[LOAD_PORT]) void'(load_queue.pop_front());
      if (load_queue.size() != 0) begin
        item = load_queue[0];
        bench_valid[LOAD_PORT] <= 1'b1;
        bench_write[LOAD_PORT] <= 1'b1;
        bench_slot[LOAD_PORT*4+:4] <= 4'(item.slot);
        bench_word[LOAD_PORT*WIDX_W+:WIDX_W] <= WIDX_W'(item.word);
        bench_wdata[LOAD_PORT*256+:256] <= item.data;
      end else begin
        bench_valid[LOAD_PORT] <= 1'b0;
      end

      // read port: reads, data three cycles later in order
      if (bench_valid[READ_PORT] && c_req_ready[READ_PORT]) begin
        read_wait.push_back(read_queue.pop_front());
      end
      if (c_rd_valid[READ_PORT]) begin
        if (read_wait.size() == 0) begin
          fail("read data without a read");
        end else begin
          item = read_wait.pop_front();
          readback[item.slot][item.word] = c_rd_data[READ_PORT*256+:256];
        end
      end
      if (read_queue.size() != 0) begin
        item = read_queue[0];
        bench_valid[READ_PORT] <= 1'b1;
        bench_write[READ_PORT] <= 1'b0;
        bench_slot[READ_PORT*4+:4] <= 4'(item.slot);
        bench_word[READ_PORT*WIDX_W+:WIDX_W] <= WIDX_W'(item.word);
      end else begin
        bench_valid[READ_PORT] <= 1'b0;
      end

      // background reads on the column port
      if (!bench_valid[NOISE_PORT] || c_req_ready[NOISE_PORT]) begin
        bench_valid[NOISE_PORT] <= chance(noise_rate);
        bench_write[NOISE_PORT] <= 1'b0;
        bench_slot[NOISE_PORT*4+:4] <= 4'(rnd() % SLOTS);
        bench_word[NOISE_PORT*WIDX_W+:WIDX_W] <= WIDX_W'(rnd() % 64);
      end
      bench_valid[7] <= 1'b0;

      // NTT windows that only read, so the data stays intact
      if (ntt_own && chance(8)) begin
        ntt_own   <= 1'b0;
        ntt_rd_en <= '0;
      end else if (!ntt_own && chance(noise_rate / 10)) begin
        ntt_own   <= 1'b1;
        ntt_slot  <= 4'(rnd() % SLOTS);
        ntt_rd_en <= '0;
      end else if (ntt_own) begin
        // one lane reads, so no two lanes meet on a bank
        ntt_rd_en <= NTT_LANES'(chance(50));
        ntt_rd_word <= '0;
        ntt_rd_word[WIDX_W-1:0] <= WIDX_W'(rnd() % 64);
      end

      mac_waits += $countones(mac_valid & ~c_req_ready[5:2]);
      own_cycles += ntt_own;
      if (pass_done) begin
        done_count++;
        last_progress = cycle;
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        fail("no progress");
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
    cycle <= cycle + 1;
  end

  task automatic clock(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic load_image(int line, int words);
    request_t item;
    for (int s = 0; s < SLOTS; s++) begin
      for (int w = 0; w < words; w++) begin
        item.slot = s;
        item.word = w;
        item.data = vec[line+s*words+w];
        load_queue.push_back(item);
      end
    end
    while (load_queue.size() != 0) @(posedge clk);
    last_progress = cycle;
  endtask

  task automatic read_slots(bit [15:0] slots, int words);
    request_t item;
    for (int s = 0; s < SLOTS; s++) begin
      if (!slots[s]) continue;
      for (int w = 0; w < words; w++) begin
        item.slot = s;
        item.word = w;
        item.data = 'x;
        read_queue.push_back(item);
      end
    end
    while (read_queue.size() != 0 || read_wait.size() != 0) @(posedge clk);
    last_progress = cycle;
  endtask

  task automatic check_slots(bit [15:0] slots, int words, int image, string what);
    int bad = 0;
    read_slots(slots, words);
    for (int s = 0; s < SLOTS; s++) begin
      if (!slots[s]) continue;
      for (int w = 0; w < words; w++) begin
        if (readback[s][w] !== vec[image+s*words+w]) bad++;
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d words differ", what, bad));
    else passed++;
  endtask

  function automatic bit [15:0] written_slots(int line);
    int flags = int'(field(line, 0));
    int slots = int'(field(line, 1));
    bit [15:0] set = '0;
    case (flags & 3)
      MAC_TENSOR: for (int i = 4; i < 7; i++) set[(slots>>(4*i))&15] = 1'b1;
      MAC_KEYIP: begin
        set[(slots>>24)&15] = 1'b1;
        set[(slots>>28)&15] = 1'b1;
      end
      default: set[(slots>>12)&15] = 1'b1;
    endcase
    return set;
  endfunction

  task automatic run_pass(int line);
    int flags;
    int target;
    flags  = int'(field(line, 0));
    target = done_count + 1;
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
    pass_valid <= 1'b0;
    while (done_count < target) @(posedge clk);
  endtask

  initial begin
    longint unsigned seed;
    string vectors;
    int chains;
    int line;
    int words;
    int npasses;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "vectors.hex";
    rng = seed * 64'h9E3779B97F4A7C15 + 64'd4242;
    for (int k = 0; k < 8; k++) void'(rnd());
    $readmemh(vectors, vec);

    pass_valid = 1'b0;
    noise_rate = 0;
    clock(5);
    rst_n <= 1'b1;
    clock(3);

    chains = int'(field(0, 0));
    line   = 1;
    for (int c = 0; c < chains; c++) begin
      words = 1 << (int'(field(line, 0)) - 3);
      npasses = int'(field(line, 1));
      noise_rate = (c == 0) ? 0 : 10 + int'(rnd() % 60);
      load_image(line + 1, words);
      line += 1 + SLOTS * words;
      for (int k = 0; k < npasses; k++) begin
        run_pass(line);
        check_slots(written_slots(line), words, line + 1, $sformatf("chain %0d pass %0d", c, k));
        line += 1 + SLOTS * words;
      end
      check_slots(16'hFFFF, words, line - SLOTS * words, $sformatf("chain %0d image", c));
    end

    $display("seed %0d BUTTERFLIES %0d LOGN_MAX %0d chains %0d", seed, BUTTERFLIES, LOGN_MAX,
             chains);
    $display("%0d port cycles of the MAC waited for a grant, NTT owned groups %0d cycles",
             mac_waits, own_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
