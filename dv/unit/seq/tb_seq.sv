// sm_seq unit bench: behavioural NTT, MAC, column and automorphism units and
// a DMA port with random latencies, tracking slot and memory contents as tokens.
module tb_seq #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter ROTATION = 0
);

  localparam BUTTERFLIES = 16;
  localparam AW = 40;
  localparam MAXE = 8192;
  localparam MAXC = 1024;
  localparam NTT_W = 138;
  localparam MAC_W = 171;
  localparam AUTO_W = 61;
  localparam X_W = 77;
  localparam COL_W = 104;
  localparam MEM_W = 72;
  localparam CFG_WORDS = 17;

  // status and kinds as in the shared definitions
  localparam ST_DONE = 2'd0;
  localparam ST_AXI_ERROR = 2'd1;
  localparam ST_BAD_PARAM = 2'd2;
  localparam MAC_TENSOR = 2'd0;
  localparam MAC_KEYIP = 2'd1;
  localparam COL_LIFT = 3'd0;
  localparam COL_SCALE_A = 3'd1;
  localparam COL_SCALE_B = 3'd2;
  localparam COL_MODUP = 3'd4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic                cmd_valid;
  logic                cmd_ready;
  logic [         7:0] cmd_opcode;
  logic [         2:0] cmd_set;
  logic [      AW-1:0] cmd_addr_a;
  logic [      AW-1:0] cmd_addr_b;
  logic [      AW-1:0] cmd_addr_key;
  logic [      AW-1:0] cmd_addr_out;
  logic [        31:0] cmd_galois;
  logic                cpl_valid;
  logic                cpl_ready;
  logic [         1:0] cpl_status;
  logic [         2:0] set_sel;
  logic [        31:0] set_cfg;
  logic [        31:0] set_t;
  logic [        31:0] set_bases;
  logic [        31:0] set_consts;
  logic [      AW-1:0] ws_base;
  logic [         4:0] tbl_entry;
  logic [        31:0] tbl_p;
  logic [        31:0] tbl_mu;
  logic [        31:0] tbl_psi;
  logic [        31:0] tbl_psi_inv;
  logic [        31:0] tbl_n_inv;
  logic [        31:0] tbl_p_inv;
  logic [        31:0] tbl_half_p;
  logic                x_valid;
  logic                x_ready;
  logic                x_write;
  logic [      AW-1:0] x_addr;
  logic [LOGN_MAX-3:0] x_words;
  logic [         3:0] x_slot;
  logic [LOGN_MAX-4:0] x_word;
  logic [         7:0] x_tag;
  logic                x_rd_done;
  logic [         7:0] x_rd_done_tag;
  logic                x_wr_done;
  logic [         7:0] x_wr_done_tag;
  logic                ntt_valid;
  logic                ntt_ready;
  logic [         3:0] ntt_slot;
  logic                ntt_inverse;
  logic [         4:0] ntt_logn;
  logic [        31:0] ntt_p;
  logic [        31:0] ntt_mu;
  logic [        31:0] ntt_root;
  logic [        31:0] ntt_n_inv;
  logic                ntt_done;
  logic                mac_valid;
  logic                mac_ready;
  logic [         1:0] mac_op;
  logic [        31:0] mac_slots;
  logic [         1:0] mac_ndig;
  logic                mac_acc_in;
  logic [         4:0] mac_logn;
  logic [        31:0] mac_p;
  logic [        31:0] mac_mu;
  logic [        31:0] mac_half_p;
  logic [        31:0] mac_p_inv;
  logic                mac_skip_c;
  logic                mac_done;
  logic                col_valid;
  logic                col_ready;
  logic [         2:0] col_kind;
  logic [         2:0] col_digit;
  logic [        12:0] col_dir;
  logic [         4:0] col_logn;
  logic [      AW-1:0] col_in_base;
  logic [      AW-1:0] col_out_base;
  logic                col_done;
  logic                auto_valid;
  logic                auto_ready;
  logic [         3:0] auto_src_slot;
  logic [         3:0] auto_dst_slot;
  logic [         4:0] auto_logn;
  logic [        31:0] auto_p;
  logic [  LOGN_MAX:0] auto_h;
  logic                auto_done;
  logic                auto_idle;
  logic                dma_err_valid;
  logic                unit_abort;
  logic                dma_idle;
  logic                ntt_idle;
  logic                mac_idle;
  logic                col_idle;

  sm_seq #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AW),
      .ROTATION   (ROTATION)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd_opcode   (cmd_opcode),
      .cmd_set      (cmd_set),
      .cmd_addr_a   (cmd_addr_a),
      .cmd_addr_b   (cmd_addr_b),
      .cmd_addr_key (cmd_addr_key),
      .cmd_addr_out (cmd_addr_out),
      .cmd_galois   (cmd_galois),
      .cpl_valid    (cpl_valid),
      .cpl_ready    (cpl_ready),
      .cpl_status   (cpl_status),
      .set_sel      (set_sel),
      .set_cfg      (set_cfg),
      .set_t        (set_t),
      .set_bases    (set_bases),
      .set_consts   (set_consts),
      .ws_base      (ws_base),
      .tbl_entry    (tbl_entry),
      .tbl_p        (tbl_p),
      .tbl_mu       (tbl_mu),
      .tbl_psi      (tbl_psi),
      .tbl_psi_inv  (tbl_psi_inv),
      .tbl_n_inv    (tbl_n_inv),
      .tbl_p_inv    (tbl_p_inv),
      .tbl_half_p   (tbl_half_p),
      .x_valid      (x_valid),
      .x_ready      (x_ready),
      .x_write      (x_write),
      .x_addr       (x_addr),
      .x_words      (x_words),
      .x_slot       (x_slot),
      .x_word       (x_word),
      .x_tag        (x_tag),
      .x_rd_done    (x_rd_done),
      .x_rd_done_tag(x_rd_done_tag),
      .x_wr_done    (x_wr_done),
      .x_wr_done_tag(x_wr_done_tag),
      .ntt_valid    (ntt_valid),
      .ntt_ready    (ntt_ready),
      .ntt_slot     (ntt_slot),
      .ntt_inverse  (ntt_inverse),
      .ntt_logn     (ntt_logn),
      .ntt_p        (ntt_p),
      .ntt_mu       (ntt_mu),
      .ntt_root     (ntt_root),
      .ntt_n_inv    (ntt_n_inv),
      .ntt_done     (ntt_done),
      .mac_valid    (mac_valid),
      .mac_ready    (mac_ready),
      .mac_op       (mac_op),
      .mac_slots    (mac_slots),
      .mac_ndig     (mac_ndig),
      .mac_acc_in   (mac_acc_in),
      .mac_logn     (mac_logn),
      .mac_p        (mac_p),
      .mac_mu       (mac_mu),
      .mac_half_p   (mac_half_p),
      .mac_p_inv    (mac_p_inv),
      .mac_skip_c   (mac_skip_c),
      .mac_done     (mac_done),
      .col_valid    (col_valid),
      .col_ready    (col_ready),
      .col_kind     (col_kind),
      .col_digit    (col_digit),
      .col_dir      (col_dir),
      .col_logn     (col_logn),
      .col_in_base  (col_in_base),
      .col_out_base (col_out_base),
      .col_done     (col_done),
      .auto_valid   (auto_valid),
      .auto_ready   (auto_ready),
      .auto_src_slot(auto_src_slot),
      .auto_dst_slot(auto_dst_slot),
      .auto_logn    (auto_logn),
      .auto_p       (auto_p),
      .auto_h       (auto_h),
      .auto_done    (auto_done),
      .auto_idle    (auto_idle),
      .dma_err_valid(dma_err_valid),
      .unit_abort   (unit_abort),
      .dma_idle     (dma_idle),
      .ntt_idle     (ntt_idle),
      .mac_idle     (mac_idle),
      .col_idle     (col_idle)
  );

  // case images
  logic        [     63:0] cfg_mem                   [MAXC];
  logic        [     31:0] set_mem                   [  32];
  logic        [     31:0] tbl_mem                   [ 224];
  logic        [NTT_W-1:0] exp_ntt                   [MAXE];
  logic        [MAC_W-1:0] exp_mac                   [MAXE];
  logic        [  X_W-1:0] exp_ld                    [MAXE];
  logic        [  X_W-1:0] exp_st                    [MAXE];
  logic        [COL_W-1:0] exp_col                   [MAXE];
  logic        [AUTO_W-1:0] exp_auto                 [MAXE];
  logic        [MEM_W-1:0] exp_mem                   [MAXE];

  // deterministic random numbers (xorshift)
  int unsigned             rng_state = 32'h1234_5678;
  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rnd() % 100) < pct;
  endfunction

  int ready_pct = 70;
  int lat_max = 24;
  int dma_lat_max = 60;
  bit perf = 1'b0;
  int cmd_timeout = 400000;

  // tokens
  function automatic int unsigned fold(int unsigned h, int unsigned w);
    return (h ^ w) * 32'h0100_0193;
  endfunction

  localparam int unsigned SEED = 32'h811c_9dc5;

  int unsigned mem_tok [longint unsigned];
  int          mem_pend[longint unsigned];
  int          mem_rd  [longint unsigned];
  int unsigned slot_tok[16];
  bit          slot_w  [16];
  int          slot_r  [16];

  function automatic int unsigned mem_get(longint unsigned addr);
    int unsigned h;
    if (mem_tok.exists(addr)) begin
      return mem_tok[addr];
    end
    h = fold(SEED, 32'h4d);
    h = fold(h, addr[31:0]);
    h = fold(h, 32'(addr >> 32));
    return h;
  endfunction

  function automatic int pend_of(longint unsigned addr);
    return mem_pend.exists(addr) ? mem_pend[addr] : 0;
  endfunction

  function automatic int rd_of(longint unsigned addr);
    return mem_rd.exists(addr) ? mem_rd[addr] : 0;
  endfunction

  // errors of the running command
  int errors = 0;
  int cmd_errors = 0;
  int cycle = 0;

  function automatic void fail(string msg);
    errors++;
    cmd_errors++;
    if (errors <= 40) begin
      $display("ERROR @%0d: %s", cycle, msg);
    end
  endfunction

  // slot access rules at pass start
  function automatic void slot_start(bit [15:0] rd, bit [15:0] wr, string who);
    for (int s = 0; s < 16; s++) begin
      if (wr[s]) begin
        if (slot_w[s] || slot_r[s] != 0) begin
          fail($sformatf(
               "%s writes slot %0d while it is busy (w %0d r %0d)", who, s, slot_w[s], slot_r[s]));
        end
      end else if (rd[s]) begin
        if (slot_w[s]) begin
          fail($sformatf("%s reads slot %0d while it is being written", who, s));
        end
      end
    end
    for (int s = 0; s < 16; s++) begin
      if (wr[s]) begin
        slot_w[s] = 1'b1;
      end else if (rd[s]) begin
        slot_r[s]++;
      end
    end
  endfunction

  function automatic void slot_end(bit [15:0] rd, bit [15:0] wr);
    for (int s = 0; s < 16; s++) begin
      if (wr[s]) begin
        slot_w[s] = 1'b0;
      end else if (rd[s]) begin
        slot_r[s]--;
      end
    end
  endfunction

  function automatic void world_reset();
    mem_pend.delete();
    mem_rd.delete();
    for (int s = 0; s < 16; s++) begin
      slot_w[s] = 1'b0;
      slot_r[s] = 0;
    end
  endfunction

  // running command
  int          cmd_index;
  logic [63:0] cur       [CFG_WORDS];
  int base_ntt, base_mac, base_ld, base_st, base_col, base_mem, base_auto;
  int got_ntt, got_mac, got_ld, got_st, got_col, got_auto;
  int accepted;
  int cur_logn, cur_l, cur_k, cur_dnum, cur_alpha;
  longint unsigned cur_lb;

  function automatic void expect_count(string unit, int got, int n);
    if (got >= n) begin
      fail($sformatf("extra %s pass beyond the %0d expected", unit, n));
    end
  endfunction

  // parameter set tables
  assign set_cfg = set_mem[4*set_sel];
  assign set_t = set_mem[4*set_sel+1];
  assign set_bases = set_mem[4*set_sel+2];
  assign set_consts = set_mem[4*set_sel+3];

  always @(posedge clk) begin
    tbl_p       <= tbl_mem[7*tbl_entry];
    tbl_mu      <= tbl_mem[7*tbl_entry+1];
    tbl_psi     <= tbl_mem[7*tbl_entry+2];
    tbl_psi_inv <= tbl_mem[7*tbl_entry+3];
    tbl_n_inv   <= tbl_mem[7*tbl_entry+4];
    tbl_p_inv   <= tbl_mem[7*tbl_entry+5];
    tbl_half_p  <= tbl_mem[7*tbl_entry+6];
  end

  // error injection and the abort rules
  int err_age;
  bit abort_q;
  bit idle_q;

  wire any_fire = (x_valid && x_ready) || (ntt_valid && ntt_ready) || (mac_valid && mac_ready) ||
                  (col_valid && col_ready) || (auto_valid && auto_ready);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      err_age <= 0;
      abort_q <= 1'b0;
      idle_q  <= 1'b1;
    end else begin
      if (dma_err_valid) begin
        err_age <= err_age + 1;
        if (err_age >= 1 && any_fire) begin
          fail("pass issued after the DMA error was seen");
        end
      end else begin
        err_age <= 0;
      end
      if (unit_abort && any_fire) begin
        fail("pass accepted while unit_abort is high");
      end
      if (abort_q && !unit_abort && !idle_q) begin
        fail("unit_abort lowered before every unit was idle");
      end
      abort_q <= unit_abort;
      idle_q  <= dma_idle && ntt_idle && mac_idle && col_idle && auto_idle;
    end
  end

  // fake NTT unit
  typedef struct {
    logic [3:0]  slot;
    int unsigned result;
    int          lat;
  } ntt_job_t;
  ntt_job_t ntt_q[$];
  ntt_job_t ntt_ret;
  int ntt_hold;

  // completions change the tracked contents while done is visible, so that
  // every acceptance check at the rising edge sees one consistent state
  always @(negedge clk) begin
    if (ntt_done) begin
      slot_tok[ntt_ret.slot] = ntt_ret.result;
      slot_end(16'(1) << ntt_ret.slot, 16'(1) << ntt_ret.slot);
    end
  end

  always @(posedge clk) begin
    ntt_done <= 1'b0;
    if (!rst_n) begin
      ntt_ready <= 1'b0;
      ntt_idle  <= 1'b1;
      ntt_hold  <= 0;
      ntt_q.delete();
    end else if (unit_abort) begin
      if (!abort_q) begin
        ntt_q.delete();
        ntt_hold <= rnd() % 40;
      end else if (ntt_hold > 0) begin
        ntt_hold <= ntt_hold - 1;
      end
      ntt_ready <= 1'b0;
      ntt_idle  <= abort_q && ntt_hold == 0;
    end else begin
      if (ntt_valid && ntt_ready) begin
        ntt_job_t job;
        logic [NTT_W-1:0] act;
        int unsigned h;
        accepted++;
        act = {ntt_slot, ntt_inverse, ntt_logn, ntt_p, ntt_mu, ntt_root, ntt_n_inv};
        expect_count("NTT", got_ntt, int'(cur[9]));
        if (got_ntt < int'(cur[9]) && act !== exp_ntt[base_ntt+got_ntt]) begin
          fail($sformatf("NTT pass %0d: got %h expected %h", got_ntt, act, exp_ntt[base_ntt+got_ntt]
               ));
        end
        got_ntt++;
        slot_start(16'(1) << ntt_slot, 16'(1) << ntt_slot, "NTT");
        h = fold(SEED, 32'h4e);
        h = fold(h, 32'(ntt_inverse));
        h = fold(h, ntt_p);
        h = fold(h, ntt_mu);
        h = fold(h, ntt_root);
        h = fold(h, ntt_n_inv);
        h = fold(h, 32'(ntt_logn));
        h = fold(h, slot_tok[ntt_slot]);
        job.slot = ntt_slot;
        job.result = h;
        job.lat = perf ? (1 << (ntt_logn - 1)) * int'(ntt_logn) / BUTTERFLIES
                       : int'(rnd() % lat_max);
        ntt_q.push_back(job);
      end
      if (ntt_q.size() > 0) begin
        if (ntt_q[0].lat > 0) begin
          ntt_q[0].lat--;
        end else begin
          ntt_ret  <= ntt_q.pop_front();
          ntt_done <= 1'b1;
        end
      end
      ntt_ready <= ntt_q.size() < 2 && chance(ready_pct);
      ntt_idle  <= ntt_q.size() == 0;
    end
  end

  // fake MAC unit
  typedef struct {
    bit [15:0]   rd;
    bit [15:0]   wr;
    logic [3:0]  out_slot[3];
    int unsigned out_tok[3];
    int          outs;
    int          lat;
  } mac_job_t;
  mac_job_t mac_q[$];
  mac_job_t mac_ret;
  int mac_hold;

  always @(negedge clk) begin
    if (mac_done) begin
      for (int i = 0; i < mac_ret.outs; i++) begin
        slot_tok[mac_ret.out_slot[i]] = mac_ret.out_tok[i];
      end
      slot_end(mac_ret.rd, mac_ret.wr);
    end
  end

  function automatic logic [3:0] nib(int i);
    return mac_slots[4*i+:4];
  endfunction

  always @(posedge clk) begin
    mac_done <= 1'b0;
    if (!rst_n) begin
      mac_ready <= 1'b0;
      mac_idle  <= 1'b1;
      mac_hold  <= 0;
      mac_q.delete();
    end else if (unit_abort) begin
      if (!abort_q) begin
        mac_q.delete();
        mac_hold <= rnd() % 40;
      end else if (mac_hold > 0) begin
        mac_hold <= mac_hold - 1;
      end
      mac_ready <= 1'b0;
      mac_idle  <= abort_q && mac_hold == 0;
    end else begin
      if (mac_valid && mac_ready) begin
        mac_job_t job;
        logic [MAC_W-1:0] act;
        int unsigned h;
        accepted++;
        act = {
          mac_op,
          mac_slots,
          mac_ndig,
          mac_acc_in,
          mac_skip_c,
          mac_logn,
          mac_p,
          mac_mu,
          mac_half_p,
          mac_p_inv
        };
        expect_count("MAC", got_mac, int'(cur[10]));
        if (got_mac < int'(cur[10]) && act !== exp_mac[base_mac+got_mac]) begin
          fail($sformatf("MAC pass %0d: got %h expected %h", got_mac, act, exp_mac[base_mac+got_mac]
               ));
        end
        got_mac++;
        job.rd = '0;
        job.wr = '0;
        if (mac_op == MAC_TENSOR) begin
          for (int i = 0; i < 4; i++) job.rd[nib(i)] = 1'b1;
          for (int i = 4; i < 7; i++) job.wr[nib(i)] = 1'b1;
          job.outs = 3;
          for (int c = 0; c < 3; c++) begin
            h = fold(SEED, 32'h54);
            h = fold(h, c);
            h = fold(h, mac_p);
            if (c == 0) begin
              h = fold(h, slot_tok[nib(0)]);
              h = fold(h, slot_tok[nib(2)]);
            end else if (c == 1) begin
              for (int i = 0; i < 4; i++) h = fold(h, slot_tok[nib(i)]);
            end else begin
              h = fold(h, slot_tok[nib(1)]);
              h = fold(h, slot_tok[nib(3)]);
            end
            job.out_slot[c] = nib(4 + c);
            job.out_tok[c]  = h;
          end
        end else if (mac_op == MAC_KEYIP) begin
          for (int i = 0; i < 3 * int'(mac_ndig); i++) job.rd[nib(i)] = 1'b1;
          if (mac_acc_in) begin
            job.rd[nib(6)] = 1'b1;
            job.rd[nib(7)] = 1'b1;
          end
          job.wr[nib(6)] = 1'b1;
          job.wr[nib(7)] = 1'b1;
          job.outs = 2;
          for (int m = 0; m < 2; m++) begin
            h = fold(SEED, 32'h4b);
            h = fold(h, mac_p);
            h = fold(h, m);
            h = fold(h, mac_acc_in ? slot_tok[nib(6+m)] : 0);
            for (int d = 0; d < int'(mac_ndig); d++) begin
              h = fold(h, slot_tok[nib(3*d)]);
              h = fold(h, slot_tok[nib(3*d+1+m)]);
            end
            job.out_slot[m] = nib(6 + m);
            job.out_tok[m]  = h;
          end
        end else begin
          // without c' the third operand slot is neither read nor folded in
          for (int i = 0; i < (mac_skip_c ? 2 : 3); i++) job.rd[nib(i)] = 1'b1;
          job.wr[nib(3)] = 1'b1;
          job.outs = 1;
          h = fold(SEED, 32'h46);
          h = fold(h, mac_p);
          h = fold(h, mac_half_p);
          h = fold(h, mac_p_inv);
          for (int i = 0; i < 2; i++) h = fold(h, slot_tok[nib(i)]);
          h = fold(h, mac_skip_c ? 0 : slot_tok[nib(2)]);
          job.out_slot[0] = nib(3);
          job.out_tok[0]  = h;
        end
        slot_start(job.rd, job.wr, "MAC");
        job.lat = perf ? (1 << (mac_logn - 3)) * 2 : int'(rnd() % lat_max);
        mac_q.push_back(job);
      end
      if (mac_q.size() > 0) begin
        if (mac_q[0].lat > 0) begin
          mac_q[0].lat--;
        end else begin
          mac_ret  <= mac_q.pop_front();
          mac_done <= 1'b1;
        end
      end
      mac_ready <= mac_q.size() < 2 && chance(ready_pct);
      mac_idle  <= mac_q.size() == 0;
    end
  end

  // fake column unit
  typedef struct {
    longint unsigned ins[20];
    int              n_in;
    longint unsigned outs[20];
    int unsigned     out_tok[20];
    int              n_out;
    int              lat;
  } col_job_t;
  col_job_t col_q[$];
  col_job_t col_ret;
  int col_hold;

  always @(negedge clk) begin
    if (col_done) begin
      for (int j = 0; j < col_ret.n_in; j++) begin
        mem_rd[col_ret.ins[j]] = rd_of(col_ret.ins[j]) - 1;
      end
      for (int j = 0; j < col_ret.n_out; j++) begin
        mem_tok[col_ret.outs[j]]  = col_ret.out_tok[j];
        mem_pend[col_ret.outs[j]] = pend_of(col_ret.outs[j]) - 1;
      end
    end
  end

  function automatic void col_counts(logic [2:0] kind, logic [2:0] digit, output int n_in,
                                     output int n_out);
    int base_size, extra;
    base_size = cur_l / cur_dnum;
    extra = cur_l % cur_dnum;
    case (kind)
      COL_LIFT: begin
        n_in  = cur_l;
        n_out = cur_k;
      end
      COL_SCALE_A: begin
        n_in  = cur_l + cur_k;
        n_out = cur_k;
      end
      COL_SCALE_B: begin
        n_in  = cur_k;
        n_out = cur_l;
      end
      COL_MODUP: begin
        n_in  = base_size + (int'(digit) < extra ? 1 : 0);
        n_out = cur_l + cur_alpha;
      end
      default: begin
        n_in  = cur_alpha;
        n_out = cur_l;
      end
    endcase
  endfunction

  always @(posedge clk) begin
    col_done <= 1'b0;
    if (!rst_n) begin
      col_ready <= 1'b0;
      col_idle  <= 1'b1;
      col_hold  <= 0;
      col_q.delete();
    end else if (unit_abort) begin
      if (!abort_q) begin
        col_q.delete();
        col_hold <= rnd() % 40;
      end else if (col_hold > 0) begin
        col_hold <= col_hold - 1;
      end
      col_ready <= 1'b0;
      col_idle  <= abort_q && col_hold == 0;
    end else begin
      if (col_valid && col_ready) begin
        col_job_t job;
        logic [COL_W-1:0] act;
        int unsigned h;
        accepted++;
        act = {col_kind, col_digit, col_dir, col_logn, col_in_base, col_out_base};
        expect_count("column", got_col, int'(cur[13]));
        if (got_col < int'(cur[13]) && act !== exp_col[base_col+got_col]) begin
          fail($sformatf(
               "column pass %0d: got %h expected %h", got_col, act, exp_col[base_col+got_col]));
        end
        got_col++;
        col_counts(col_kind, col_digit, job.n_in, job.n_out);
        for (int j = 0; j < job.n_in; j++) begin
          job.ins[j] = col_in_base + longint'(j) * cur_lb;
          if (pend_of(job.ins[j]) != 0) begin
            fail($sformatf("column pass reads limb %h before its write finished", job.ins[j]));
          end
          mem_rd[job.ins[j]] = rd_of(job.ins[j]) + 1;
        end
        for (int j = 0; j < job.n_out; j++) begin
          h = fold(SEED, 32'h43);
          h = fold(h, 32'(col_kind));
          h = fold(h, 32'(col_digit));
          h = fold(h, 32'(col_dir));
          h = fold(h, 32'(col_logn));
          h = fold(h, j);
          for (int i = 0; i < job.n_in; i++) h = fold(h, mem_get(job.ins[i]));
          job.outs[j] = col_out_base + longint'(j) * cur_lb;
          job.out_tok[j] = h;
          if (pend_of(job.outs[j]) != 0 || rd_of(job.outs[j]) != 0) begin
            fail($sformatf("column pass writes limb %h while it is in use", job.outs[j]));
          end
          mem_pend[job.outs[j]] = pend_of(job.outs[j]) + 1;
        end
        job.lat = perf ? (1 << cur_logn) * job.n_in / (BUTTERFLIES / 4) + 600
                       : int'(rnd() % (3 * lat_max));
        col_q.push_back(job);
      end
      if (col_q.size() > 0) begin
        if (col_q[0].lat > 0) begin
          col_q[0].lat--;
        end else begin
          col_ret  <= col_q.pop_front();
          col_done <= 1'b1;
        end
      end
      col_ready <= col_q.size() < 2 && chance(ready_pct);
      col_idle  <= col_q.size() == 0;
    end
  end

  // fake automorphism unit
  typedef struct {
    logic [3:0]  src;
    logic [3:0]  dst;
    int unsigned result;
    int          lat;
  } auto_job_t;
  auto_job_t auto_q[$];
  auto_job_t auto_ret;
  int auto_hold;

  always @(negedge clk) begin
    if (auto_done) begin
      slot_tok[auto_ret.dst] = auto_ret.result;
      slot_end(16'(1) << auto_ret.src, 16'(1) << auto_ret.dst);
    end
  end

  always @(posedge clk) begin
    auto_done <= 1'b0;
    if (!rst_n) begin
      auto_ready <= 1'b0;
      auto_idle  <= 1'b1;
      auto_hold  <= 0;
      auto_q.delete();
    end else if (ROTATION == 0) begin
      // no automorphisms, and no draws that would change the multiply cases
      auto_ready <= 1'b0;
      auto_idle  <= 1'b1;
    end else if (unit_abort) begin
      if (!abort_q) begin
        auto_q.delete();
        auto_hold <= rnd() % 40;
      end else if (auto_hold > 0) begin
        auto_hold <= auto_hold - 1;
      end
      auto_ready <= 1'b0;
      auto_idle  <= abort_q && auto_hold == 0;
    end else begin
      if (auto_valid && auto_ready) begin
        auto_job_t job;
        logic [AUTO_W-1:0] act;
        int unsigned h;
        accepted++;
        act = {auto_src_slot, auto_dst_slot, auto_logn, auto_p, 16'(auto_h)};
        expect_count("AUTO", got_auto, int'(cur[16]));
        if (got_auto < int'(cur[16]) && act !== exp_auto[base_auto+got_auto]) begin
          fail($sformatf("AUTO pass %0d: got %h expected %h", got_auto, act,
                         exp_auto[base_auto+got_auto]));
        end
        got_auto++;
        if (auto_src_slot == auto_dst_slot) begin
          fail("AUTO pass with the same source and destination slot");
        end
        slot_start(16'(1) << auto_src_slot, 16'(1) << auto_dst_slot, "AUTO");
        h = fold(SEED, 32'h41);
        h = fold(h, auto_p);
        h = fold(h, 32'(auto_h));
        h = fold(h, 32'(auto_logn));
        h = fold(h, slot_tok[auto_src_slot]);
        job.src = auto_src_slot;
        job.dst = auto_dst_slot;
        job.result = h;
        // one buffer: fill and drain, N/8 words each
        job.lat = perf ? (1 << (auto_logn - 2)) : int'(rnd() % lat_max);
        auto_q.push_back(job);
      end
      if (auto_q.size() > 0) begin
        if (auto_q[0].lat > 0) begin
          auto_q[0].lat--;
        end else begin
          auto_ret  <= auto_q.pop_front();
          auto_done <= 1'b1;
        end
      end
      auto_ready <= auto_q.size() < 2 && chance(ready_pct);
      auto_idle  <= auto_q.size() == 0;
    end
  end

  // fake DMA port 0: transfers complete out of order
  typedef struct {
    bit              write;
    longint unsigned addr;
    logic [3:0]      slot;
    logic [7:0]      tag;
    int unsigned     tok;
    int              lat;
  } xfer_t;
  xfer_t xq[$];
  xfer_t xr_ret;
  xfer_t xw_ret;
  bit    x_drop;
  int dma_hold;

  always @(negedge clk) begin
    if (x_wr_done && !x_drop) begin
      mem_tok[xw_ret.addr]  = xw_ret.tok;
      mem_pend[xw_ret.addr] = pend_of(xw_ret.addr) - 1;
      slot_end(16'(1) << xw_ret.slot, 16'h0);
    end
    if (x_rd_done && !x_drop) begin
      slot_tok[xr_ret.slot] = xr_ret.tok;
      mem_rd[xr_ret.addr]   = rd_of(xr_ret.addr) - 1;
      slot_end(16'h0, 16'(1) << xr_ret.slot);
    end
  end
  int dma_busy_rd;
  bit rd_sent;
  bit wr_sent;

  always @(posedge clk) begin
    x_rd_done <= 1'b0;
    x_wr_done <= 1'b0;
    if (!rst_n) begin
      x_ready <= 1'b0;
      x_drop <= 1'b0;
      dma_idle <= 1'b1;
      dma_hold <= 0;
      dma_busy_rd <= 0;
      xq.delete();
    end else if (unit_abort) begin
      // issued transfers may still complete, and sm_seq must ignore them
      x_drop <= 1'b1;
      if (!abort_q) begin
        dma_hold <= rnd() % 60;
      end else if (dma_hold > 0) begin
        dma_hold <= dma_hold - 1;
      end
      if (xq.size() > 0 && chance(20)) begin
        if (xq[0].write) begin
          x_wr_done <= 1'b1;
          x_wr_done_tag <= xq[0].tag;
        end else begin
          x_rd_done <= 1'b1;
          x_rd_done_tag <= xq[0].tag;
        end
        xq.delete(0);
      end
      x_ready  <= 1'b0;
      dma_idle <= abort_q && dma_hold == 0 && xq.size() == 0;
    end else begin
      x_drop <= 1'b0;
      if (x_valid && x_ready) begin
        xfer_t t;
        logic [X_W-1:0] act;
        accepted++;
        act = {x_write, x_addr, 16'(x_words), x_slot, 16'(x_word)};
        if (x_write) begin
          expect_count("STORE", got_st, int'(cur[12]));
          if (got_st < int'(cur[12]) && act !== exp_st[base_st+got_st]) begin
            fail($sformatf("STORE %0d: got %h expected %h", got_st, act, exp_st[base_st+got_st]));
          end
          got_st++;
        end else begin
          expect_count("LOAD", got_ld, int'(cur[11]));
          if (got_ld < int'(cur[11]) && act !== exp_ld[base_ld+got_ld]) begin
            fail($sformatf("LOAD %0d: got %h expected %h", got_ld, act, exp_ld[base_ld+got_ld]));
          end
          got_ld++;
        end
        t.write = x_write;
        t.addr  = x_addr;
        t.slot  = x_slot;
        t.tag   = x_tag;
        if (x_write) begin
          slot_start(16'(1) << x_slot, 16'h0, "STORE");
          t.tok = slot_tok[x_slot];
          if (pend_of(t.addr) != 0 || rd_of(t.addr) != 0) begin
            fail($sformatf("STORE to limb %h while it is in use", t.addr));
          end
          mem_pend[t.addr] = pend_of(t.addr) + 1;
        end else begin
          slot_start(16'h0, 16'(1) << x_slot, "LOAD");
          if (pend_of(t.addr) != 0) begin
            fail($sformatf("LOAD of limb %h before its write finished", t.addr));
          end
          t.tok = mem_get(t.addr);
          mem_rd[t.addr] = rd_of(t.addr) + 1;
        end
        t.lat = perf ? (1 << (cur_logn - 3)) + 300 + int'(rnd() % 64) : int'(rnd() % dma_lat_max);
        if (perf && !x_write) begin
          // reads share one 256-bit channel
          t.lat = t.lat + dma_busy_rd;
          dma_busy_rd <= dma_busy_rd + (1 << (cur_logn - 3));
        end
        xq.push_back(t);
      end else if (dma_busy_rd > 0) begin
        dma_busy_rd <= dma_busy_rd - 1;
      end
      rd_sent = 1'b0;
      wr_sent = 1'b0;
      for (int i = 0; i < xq.size(); i++) begin
        if (xq[i].lat > 0) begin
          xq[i].lat--;
        end
      end
      for (int i = 0; i < xq.size(); i++) begin
        if (xq[i].lat == 0 && ((xq[i].write && !wr_sent) || (!xq[i].write && !rd_sent))) begin
          if (xq[i].write) begin
            xw_ret <= xq[i];
            x_wr_done <= 1'b1;
            x_wr_done_tag <= xq[i].tag;
            wr_sent = 1'b1;
          end else begin
            xr_ret <= xq[i];
            x_rd_done <= 1'b1;
            x_rd_done_tag <= xq[i].tag;
            rd_sent = 1'b1;
          end
          xq.delete(i);
          i--;
        end
      end
      x_ready  <= xq.size() < 8 && chance(ready_pct);
      dma_idle <= xq.size() == 0;
    end
  end

  // command driver
  int passed = 0;
  int failed = 0;
  int ncmd;
  int t_start;
  int n_ntt_busy;

  bit err_armed = 1'b0;
  bit err_clear = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || err_clear) begin
      dma_err_valid <= 1'b0;
      err_clear = 1'b0;
    end else if (err_armed && accepted >= int'(cur[8])) begin
      dma_err_valid <= 1'b1;
      err_armed = 1'b0;
    end
    if (rst_n && ntt_q.size() > 0) begin
      n_ntt_busy <= n_ntt_busy + 1;
    end
  end

  always @(posedge clk) begin
    cpl_ready <= chance(50);
  end

  // Stop at the first error. A command that failed can leave the sequencer
  // waiting on a pass that never comes, and the next command would hang.
  always @(posedge clk) begin
    if (errors != 0) begin
      $display("cmd %0d (op %0d set %0d): FAIL, stopped at the first error", cmd_index, cur[0],
               cur[1]);
      $display("RESULT %0d %0d", passed, (failed == 0) ? 1 : failed);
      $finish;
    end
  end

  initial begin
    string dir;
    int seed;
    if (!$value$plusargs("case=%s", dir)) begin
      $display("usage: +case=<directory> [+seed=<n>] [+perf]");
      $finish;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = 32'(seed) * 32'h9e37_79b9 + 32'h1;
    end
    if ($test$plusargs("perf")) begin
      perf = 1'b1;
      ready_pct = 100;
      // About twice the 2.07 M cycles that 1.3 times the butterfly bound
      // allows the perf case, so that a hung command ends within a minute.
      cmd_timeout = 4000000;
    end
    $readmemh({dir, "/cfg.hex"}, cfg_mem);
    $readmemh({dir, "/sets.hex"}, set_mem);
    $readmemh({dir, "/tbl.hex"}, tbl_mem);
    $readmemh({dir, "/ntt.hex"}, exp_ntt);
    $readmemh({dir, "/mac.hex"}, exp_mac);
    $readmemh({dir, "/ld.hex"}, exp_ld);
    $readmemh({dir, "/st.hex"}, exp_st);
    $readmemh({dir, "/col.hex"}, exp_col);
    $readmemh({dir, "/auto.hex"}, exp_auto);
    $readmemh({dir, "/mem.hex"}, exp_mem);

    ncmd = int'(cfg_mem[0]);
    cmd_valid = 1'b0;
    for (int i = 0; i < CFG_WORDS; i++) cur[i] = '0;
    base_ntt = 0;
    base_mac = 0;
    base_ld  = 0;
    base_st  = 0;
    base_col = 0;
    base_mem = 0;
    base_auto = 0;
    world_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (cmd_index = 0; cmd_index < ncmd; cmd_index++) begin
      logic [31:0] cfgw;
      int wait_cycles;
      for (int i = 0; i < CFG_WORDS; i++) cur[i] = cfg_mem[1+cmd_index*CFG_WORDS+i];
      cfgw = set_mem[4*int'(cur[1])];
      cur_logn = int'(cfgw[4:0]);
      cur_l = int'(cfgw[11:8]);
      cur_k = int'(cfgw[15:12]);
      cur_dnum = int'(cfgw[19:16]);
      cur_alpha = cur_dnum == 0 ? 0 : (cur_l + cur_dnum - 1) / cur_dnum;
      cur_lb = 64'd4 << cur_logn;
      got_ntt = 0;
      got_mac = 0;
      got_ld = 0;
      got_st = 0;
      got_col = 0;
      got_auto = 0;
      accepted = 0;
      cmd_errors = 0;
      n_ntt_busy = 0;
      t_start = cycle;
      err_armed = cur[8] != 0;

      @(posedge clk);
      cmd_valid    <= 1'b1;
      cmd_opcode   <= cur[0][7:0];
      cmd_set      <= cur[1][2:0];
      cmd_addr_a   <= cur[2][AW-1:0];
      cmd_addr_b   <= cur[3][AW-1:0];
      cmd_addr_key <= cur[4][AW-1:0];
      cmd_addr_out <= cur[5][AW-1:0];
      cmd_galois   <= cur[15][31:0];
      ws_base      <= cur[6][AW-1:0];
      wait_cycles = 0;
      do begin
        @(posedge clk);
        wait_cycles++;
      end while (!(cmd_valid && cmd_ready) && wait_cycles < cmd_timeout);
      if (wait_cycles >= cmd_timeout) fail("command not accepted");
      cmd_valid  <= 1'b0;
      cmd_opcode <= 8'hxx;
      cmd_addr_a <= 'x;

      wait_cycles = 0;
      do begin
        @(posedge clk);
        wait_cycles++;
      end while (!(cpl_valid && cpl_ready) && wait_cycles < cmd_timeout);
      if (wait_cycles >= cmd_timeout) begin
        fail("command timed out");
        $display("  queued ntt %0d mac %0d col %0d auto %0d dma %0d", ntt_q.size(), mac_q.size(),
                 col_q.size(), auto_q.size(), xq.size());
      end else if (cpl_status !== cur[7][1:0]) begin
        fail($sformatf("status %0d, expected %0d", cpl_status, cur[7]));
      end

      if (cur[7][1:0] == ST_DONE || cur[7][1:0] == ST_BAD_PARAM) begin
        if (got_ntt != int'(cur[9]) || got_mac != int'(cur[10]) || got_ld != int'(cur[11]) ||
            got_st != int'(cur[12]) || got_col != int'(cur[13]) || got_auto != int'(cur[16])) begin
          fail($sformatf(
               "pass counts ntt %0d/%0d mac %0d/%0d ld %0d/%0d st %0d/%0d col %0d/%0d auto %0d/%0d",
               got_ntt,
               cur[9],
               got_mac,
               cur[10],
               got_ld,
               cur[11],
               got_st,
               cur[12],
               got_col,
               cur[13],
               got_auto,
               cur[16]
               ));
        end
        if (xq.size() != 0 || ntt_q.size() != 0 || mac_q.size() != 0 || col_q.size() != 0 ||
            auto_q.size() != 0) begin
          fail("completion reported with work still outstanding");
        end
        for (int i = 0; i < int'(cur[14]); i++) begin
          logic [MEM_W-1:0] e;
          e = exp_mem[base_mem+i];
          if (mem_get(longint'(e[71:32])) !== e[31:0]) begin
            fail($sformatf(
                 "limb %h holds %h, expected %h", e[71:32], mem_get(longint'(e[71:32])), e[31:0]));
          end
        end
      end else begin
        if (!dma_err_valid) begin
          fail("abort case finished before the error was injected");
        end
        world_reset();
      end
      err_clear = 1'b1;
      @(posedge clk);

      base_ntt += int'(cur[9]);
      base_mac += int'(cur[10]);
      base_ld += int'(cur[11]);
      base_st += int'(cur[12]);
      base_col += int'(cur[13]);
      base_mem += int'(cur[14]);
      base_auto += int'(cur[16]);
      if (perf) begin
        // butterfly bound: every NTT pass takes N/2 log2 N / BUTTERFLIES cycles
        longint bound;
        bound = longint'(got_ntt) * ((64'd1 << (cur_logn - 1)) * cur_logn / BUTTERFLIES);
        $display("PERF cmd %0d: %0d cycles, bound %0d, ratio %0.3f, NTT busy %0d cycles", cmd_index,
                 cycle - t_start, bound, real'(cycle - t_start) / real'(bound), n_ntt_busy);
        if (cur[0] == 2 && real'(cycle - t_start) > 1.3 * real'(bound)) begin
          fail("MUL_RELIN slower than 1.3 times the butterfly bound");
        end
        if (cur[0] == 3 && real'(cycle - t_start) > 1.3 * real'(bound)) begin
          fail("ROTATE slower than 1.3 times the butterfly bound");
        end
      end
      if (cmd_errors == 0) begin
        passed++;
        $display("cmd %0d (op %0d set %0d): PASS", cmd_index, cur[0], cur[1]);
      end else begin
        failed++;
        $display("cmd %0d (op %0d set %0d): FAIL (%0d errors)", cmd_index, cur[0], cur[1],
                 cmd_errors);
      end
      repeat (rnd() % 5) @(posedge clk);
    end
    $display("RESULT %0d %0d", passed, failed);
    $finish;
  end

endmodule
