// Unit bench of sm_dma: random transfers on both ports, descriptor and record
// traffic, injected error responses, abort and reset under traffic, and the
// sustained rate of both engines.
module tb_dma;

  parameter AXI_DATA_W = 256;
  parameter LOGN_MAX = 14;
  parameter AXI_ADDR_W = 40;
  parameter AXI_ID_W = 5;
  parameter longint SEED = 1;

  localparam AW = AXI_ADDR_W;
  localparam XLEN_W = LOGN_MAX - 2;
  localparam WIDX_W = LOGN_MAX - 3;
  localparam WORDS = 1 << WIDX_W;
  localparam BEAT_BYTES = AXI_DATA_W / 8;
  localparam BPW = 256 / AXI_DATA_W;
  localparam IDS = 1 << AXI_ID_W;
  localparam longint READ_BASE = 64'h12_0000_0000;
  localparam longint READ_SPAN = 64'h100_0000;
  localparam longint WRITE_BASE = 64'h34_0000_0000;
  localparam DEST_SLOTS = 10;
  localparam FREE = -1;

  // ---------------------------------------------------------------------
  // clock, reset and DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic [    AXI_ID_W-1:0] m_axi_awid;
  logic [          AW-1:0] m_axi_awaddr;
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
  logic [          AW-1:0] m_axi_araddr;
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

  logic [             1:0] x_valid;
  logic [             1:0] x_ready;
  logic [             1:0] x_write;
  logic [          AW-1:0] x_addr          [2];
  logic [      XLEN_W-1:0] x_words         [2];
  logic [             3:0] x_slot          [2];
  logic [      WIDX_W-1:0] x_word          [2];
  logic [             7:0] x_tag           [2];
  logic [             1:0] x_rd_done;
  logic [            15:0] x_rd_done_tag;
  logic [             1:0] x_wr_done;
  logic [            15:0] x_wr_done_tag;

  logic                    d_rd_valid;
  logic                    d_rd_ready;
  logic [          AW-1:0] d_rd_addr;
  logic                    d_rdata_valid;
  logic [           255:0] d_rdata;
  logic                    d_rd_done;
  logic                    d_rd_err;
  logic                    d_wr_valid;
  logic                    d_wr_ready;
  logic [          AW-1:0] d_wr_addr;
  logic [           255:0] d_wr_data;
  logic                    d_wr_done;
  logic                    d_wr_err;

  logic                    err_clear;
  logic                    err_valid;
  logic [          AW-1:0] err_addr;
  logic [             1:0] err_resp;
  logic                    err_write;
  logic                    abort;
  logic                    idle;

  logic                    spin_req_valid;
  logic                    spin_req_ready;
  logic [             3:0] spin_req_slot;
  logic [      WIDX_W-1:0] spin_req_word;
  logic [           255:0] spin_req_wdata;
  logic                    spout_req_valid;
  logic                    spout_req_ready;
  logic [             3:0] spout_req_slot;
  logic [      WIDX_W-1:0] spout_req_word;
  logic                    spout_rd_valid;
  logic [           255:0] spout_rd_data;

  sm_dma #(
      .LOGN_MAX  (LOGN_MAX),
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_ID_W  (AXI_ID_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .x_valid        (x_valid),
      .x_ready        (x_ready),
      .x_write        (x_write),
      .x_addr         ({x_addr[1], x_addr[0]}),
      .x_words        ({x_words[1], x_words[0]}),
      .x_slot         ({x_slot[1], x_slot[0]}),
      .x_word         ({x_word[1], x_word[0]}),
      .x_tag          ({x_tag[1], x_tag[0]}),
      .x_rd_done      (x_rd_done),
      .x_rd_done_tag  (x_rd_done_tag),
      .x_wr_done      (x_wr_done),
      .x_wr_done_tag  (x_wr_done_tag),
      .d_rd_valid     (d_rd_valid),
      .d_rd_ready     (d_rd_ready),
      .d_rd_addr      (d_rd_addr),
      .d_rdata_valid  (d_rdata_valid),
      .d_rdata        (d_rdata),
      .d_rd_done      (d_rd_done),
      .d_rd_err       (d_rd_err),
      .d_wr_valid     (d_wr_valid),
      .d_wr_ready     (d_wr_ready),
      .d_wr_addr      (d_wr_addr),
      .d_wr_data      (d_wr_data),
      .d_wr_done      (d_wr_done),
      .d_wr_err       (d_wr_err),
      .err_clear      (err_clear),
      .err_valid      (err_valid),
      .err_addr       (err_addr),
      .err_resp       (err_resp),
      .err_write      (err_write),
      .abort          (abort),
      .idle           (idle),
      .spin_req_valid (spin_req_valid),
      .spin_req_ready (spin_req_ready),
      .spin_req_slot  (spin_req_slot),
      .spin_req_word  (spin_req_word),
      .spin_req_wdata (spin_req_wdata),
      .spout_req_valid(spout_req_valid),
      .spout_req_ready(spout_req_ready),
      .spout_req_slot (spout_req_slot),
      .spout_req_word (spout_req_word),
      .spout_rd_valid (spout_rd_valid),
      .spout_rd_data  (spout_rd_data)
  );

  tb_dma_mem #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_ID_W  (AXI_ID_W)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  tb_dma_spad #(
      .WIDX_W(WIDX_W),
      .RD_LAT(3)
  ) u_spad (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (spin_req_valid),
      .in_ready    (spin_req_ready),
      .in_slot     (spin_req_slot),
      .in_word     (spin_req_word),
      .in_wdata    (spin_req_wdata),
      .out_valid   (spout_req_valid),
      .out_ready   (spout_req_ready),
      .out_slot    (spout_req_slot),
      .out_word    (spout_req_word),
      .out_rd_valid(spout_rd_valid),
      .out_rd_data (spout_rd_data)
  );

  // ---------------------------------------------------------------------
  // bench state

  longint unsigned rng = 64'h853C49E6748FEA9B;

  function automatic int unsigned rnd(int unsigned n);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return (n == 0) ? 0 : int'(rng % n);
  endfunction

  function automatic bit chance(int pct);
    return rnd(100) < pct;
  endfunction

  int errors = 0;
  int checks = 0;
  int captured = 0;
  int cancelled = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("%0t tb: %s", $time, msg);
  endfunction

  typedef struct {
    int     port;
    bit     write;
    longint addr;
    int     words;
    int     slot;
    int     word;
    int     tag;
    int     got;
    int     bursts;
    int     resps;
    bit     done;
    bit     cancelled;
  } xfer_t;

  xfer_t  xf                     [  $];
  int     active                 [  2]     [  256];
  int     owner                  [ 16]     [WORDS];
  bit     wrote                  [ 16]     [WORDS];
  int     exp_ar                 [longint];
  int     exp_aw                 [longint];
  int     exp_aw_len             [longint];
  int     id_xfer                [IDS];
  longint write_ptr = WRITE_BASE;

  // stimulus controls
  int     left                   [  2];
  int     issue_pct = 60;
  int     write_pct = 50;
  int     max_words = WORDS;
  int     fixed_words = 0;
  bit     reads_only = 0;
  bit     writes_only = 0;
  bit     bad_writes = 0;
  bit     desc_on = 1;
  int     next_tag               [  2];

  // expected bursts of a transfer, from the burst rule
  function automatic int split(longint addr, int beats, bit write, int idx);
    int n = 0;
    while (beats > 0) begin
      int to_page = int'((4096 - (addr % 4096)) / BEAT_BYTES);
      int len = (beats < 16) ? beats : 16;
      if (to_page < len) len = to_page;
      if (write) begin
        exp_aw[addr] = idx;
        exp_aw_len[addr] = len;
      end else begin
        exp_ar[addr*32+len] = exp_ar.exists(addr * 32 + len) ? exp_ar[addr*32+len] + 1 : 1;
      end
      addr += len * BEAT_BYTES;
      beats -= len;
      n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------
  // transfer drivers

  xfer_t pend[2];

  // every write buffer has granules of its own, so an injected error
  // never reaches a neighbour
  function automatic longint granule_end(longint a);
    return (a + 511) / 512 * 512;
  endfunction

  function automatic bit free_dest(int slot, int word, int words);
    for (int w = word; w < word + words; w++) if (owner[slot][w] != FREE) return 0;
    return 1;
  endfunction

  function automatic int pick_words();
    int r = rnd(100);
    int n;
    if (fixed_words > 0) return fixed_words;
    if (r < 50) n = 1 + rnd(32);
    else if (r < 80) n = 33 + rnd(480);
    else n = 513 + rnd(WORDS - 512);
    if (n > max_words) n = 1 + rnd(max_words);
    return n;
  endfunction

  function automatic bit tag_free(int p, int tag);
    return active[p][tag] == FREE;
  endfunction

  function automatic bit prepare(int p);
    xfer_t t;
    int tries;
    t.port = p;
    t.write = writes_only ? 1 : reads_only ? 0 : chance(write_pct);
    t.words = pick_words();
    t.got = 0;
    t.resps = 0;
    t.done = 0;
    t.cancelled = 0;
    t.tag = next_tag[p];
    tries = 0;
    while (!tag_free(
        p, t.tag
    ) && tries < 256) begin
      t.tag = (t.tag + 1) % 256;
      tries++;
    end
    if (!tag_free(p, t.tag)) return 0;
    next_tag[p] = (t.tag + 1) % 256;
    if (t.write) begin
      t.slot = DEST_SLOTS + rnd(16 - DEST_SLOTS);
      t.word = rnd(WORDS - t.words + 1);
      t.addr = write_ptr + 32 * rnd(160);
      write_ptr = granule_end(t.addr + 32 * t.words + 32 * rnd(3));
      if (bad_writes && chance(15))
        u_mem.mark_bad(t.addr + 32 * rnd(t.words), chance(50) ? 2'b10 : 2'b11);
    end else begin
      tries = 0;
      do begin
        t.slot = rnd(DEST_SLOTS);
        t.word = rnd(WORDS - t.words + 1);
        tries++;
      end while (!free_dest(
          t.slot, t.word, t.words
      ) && tries < 8);
      if (!free_dest(t.slot, t.word, t.words)) return 0;
      for (int w = t.word; w < t.word + t.words; w++) begin
        owner[t.slot][w] = -2 - p;
        wrote[t.slot][w] = 0;
      end
      t.addr = READ_BASE + 32 * longint'(rnd(int'(READ_SPAN / 32) - t.words));
    end
    active[p][t.tag] = -2;
    pend[p] = t;
    return 1;
  endfunction

  function automatic void accept(int p);
    int idx = xf.size();
    xfer_t t = pend[p];
    t.bursts = split(t.addr, t.words * BPW, t.write, idx);
    xf.push_back(t);
    active[p][t.tag] = idx;
    if (!t.write) for (int w = t.word; w < t.word + t.words; w++) owner[t.slot][w] = idx;
  endfunction

  for (genvar gp = 0; gp < 2; gp++) begin : g_drive
    always @(posedge clk) begin
      if (!rst_n) begin
        x_valid[gp] <= 1'b0;
      end else begin
        bit offer;
        offer = !x_valid[gp];
        if (x_valid[gp] && x_ready[gp]) begin
          accept(gp);
          offer = 1;
        end
        if (offer) begin
          x_valid[gp] <= 1'b0;
          if (left[gp] > 0 && chance(issue_pct) && prepare(gp)) begin
            left[gp]--;
            x_valid[gp] <= 1'b1;
            x_write[gp] <= pend[gp].write;
            x_addr[gp]  <= pend[gp].addr[AW-1:0];
            x_words[gp] <= XLEN_W'(pend[gp].words);
            x_slot[gp]  <= 4'(pend[gp].slot);
            x_word[gp]  <= WIDX_W'(pend[gp].word);
            x_tag[gp]   <= 8'(pend[gp].tag);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // descriptor fetches and record writes

  bit             desc_pend = 0;
  bit             desc_seen_ar = 0;
  longint         desc_addr;
  int             desc_got;
  bit             desc_bad;
  bit             rec_pend = 0;
  bit             rec_seen_aw = 0;
  longint         rec_addr;
  logic   [255:0] rec_data;
  bit             rec_bad;
  int             desc_count = 0;
  int             rec_count = 0;

  function automatic logic [255:0] mem_word(longint a);
    if (BPW == 1) return 256'(u_mem.peek(a));
    return {u_mem.peek(a + 16), u_mem.peek(a)};
  endfunction

  function automatic bit [1:0] word_resp(longint a);
    bit [1:0] r = u_mem.resp_at(a);
    if (BPW == 2 && u_mem.resp_at(a + 16) > r) r = u_mem.resp_at(a + 16);
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      d_rd_valid <= 1'b0;
      d_wr_valid <= 1'b0;
    end else begin
      if (d_rd_valid && d_rd_ready) begin
        d_rd_valid <= 1'b0;
        desc_pend    = 1;
        desc_seen_ar = 0;
        desc_addr    = longint'(d_rd_addr);
        desc_got     = 0;
        desc_bad     = (word_resp(desc_addr) >= 2'b10) || (word_resp(desc_addr + 32) >= 2'b10);
      end else if (!d_rd_valid && !desc_pend && desc_on && chance(2)) begin
        d_rd_valid <= 1'b1;
        d_rd_addr  <= AW'(READ_BASE + 64 * longint'(rnd(int'(READ_SPAN / 64))));
      end
      if (d_wr_valid && d_wr_ready) begin
        d_wr_valid <= 1'b0;
        rec_pend    = 1;
        rec_seen_aw = 0;
        rec_addr    = longint'(d_wr_addr);
        rec_data    = d_wr_data;
        rec_bad     = word_resp(rec_addr) >= 2'b10;
      end else if (!d_wr_valid && !rec_pend && desc_on && chance(2)) begin
        d_wr_valid <= 1'b1;
        d_wr_addr  <= AW'(write_ptr);
        for (int i = 0; i < 8; i++) d_wr_data[i*32+:32] <= rnd(32'hFFFF_FFFF);
        if (bad_writes && chance(20)) u_mem.mark_bad(write_ptr, 2'b10);
        write_ptr = granule_end(write_ptr + 32 * (1 + rnd(3)));
      end

      // descriptor words in order, then done
      if (d_rdata_valid) begin
        checks++;
        if (!desc_pend || desc_got >= 2) fail("descriptor word without a fetch");
        else if (d_rdata !== mem_word(desc_addr + 32 * desc_got))
          fail($sformatf("descriptor word %0d at %h wrong", desc_got, desc_addr));
        desc_got++;
      end
      if (d_rd_done) begin
        checks++;
        if (!desc_pend) fail("descriptor done without a fetch");
        if (desc_got != 2) fail($sformatf("descriptor done after %0d words", desc_got));
        if (d_rd_err != desc_bad)
          fail($sformatf("descriptor error flag %0d, expected %0d", d_rd_err, desc_bad));
        desc_pend = 0;
        desc_count++;
      end
      if (d_wr_done) begin
        checks++;
        if (!rec_pend || !rec_seen_aw) fail("record done without a write");
        if (mem_word(rec_addr) !== rec_data) fail($sformatf("record at %h wrong", rec_addr));
        if (d_wr_err != rec_bad)
          fail($sformatf("record error flag %0d, expected %0d", d_wr_err, rec_bad));
        rec_pend = 0;
        rec_count++;
      end
    end
  end

  // ---------------------------------------------------------------------
  // bus monitors

  int ar_after_abort = 0;
  int aw_after_abort = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && m_axi_arready) begin
        longint a;
        int len;
        a   = longint'(m_axi_araddr);
        len = int'(m_axi_arlen) + 1;
        checks++;
        if (desc_pend && !desc_seen_ar && a == desc_addr && len == 2 * BPW) begin
          desc_seen_ar = 1;
        end else if (exp_ar.exists(a * 32 + len) && exp_ar[a*32+len] > 0) begin
          if (abort) ar_after_abort++;
          exp_ar[a*32+len]--;
          if (exp_ar[a*32+len] == 0) exp_ar.delete(a * 32 + len);
        end else begin
          fail($sformatf("unexpected read burst %h len %0d", a, len));
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        longint a;
        int len;
        a   = longint'(m_axi_awaddr);
        len = int'(m_axi_awlen) + 1;
        checks++;
        id_xfer[m_axi_awid] = FREE;
        if (rec_pend && !rec_seen_aw && a == rec_addr && len == BPW) begin
          rec_seen_aw = 1;
        end else if (exp_aw.exists(a) && exp_aw_len[a] == len) begin
          if (abort) aw_after_abort++;
          id_xfer[m_axi_awid] = exp_aw[a];
          exp_aw.delete(a);
          exp_aw_len.delete(a);
        end else begin
          fail($sformatf("unexpected write burst %h len %0d", a, len));
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        int idx;
        idx = id_xfer[m_axi_bid];
        if (idx >= 0) xf[idx].resps++;
        id_xfer[m_axi_bid] = FREE;
      end

      // words into the scratchpad
      if (spin_req_valid && spin_req_ready) begin
        int s;
        int w;
        int idx;
        longint a;
        s   = int'(spin_req_slot);
        w   = int'(spin_req_word);
        idx = owner[s][w];
        checks++;
        if (idx < 0) begin
          fail($sformatf("scratchpad write to slot %0d word %0d outside any transfer", s, w));
        end else begin
          a = xf[idx].addr + 32 * longint'(w - xf[idx].word);
          if (wrote[s][w]) fail($sformatf("slot %0d word %0d written twice", s, w));
          if (spin_req_wdata !== mem_word(a))
            fail($sformatf("slot %0d word %0d: data of %h wrong", s, w, a));
          wrote[s][w] = 1;
          xf[idx].got++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // completions

  function automatic void check_write(int idx);
    for (int i = 0; i < xf[idx].words; i++) begin
      if (mem_word(xf[idx].addr + 32 * i) !== u_spad.pattern(xf[idx].slot, xf[idx].word + i)) begin
        fail($sformatf("write transfer tag %0d word %0d wrong in memory", xf[idx].tag, i));
        break;
      end
    end
  endfunction

  function automatic void complete(int p, bit write, int tag);
    int idx = active[p][tag];
    checks++;
    if (idx < 0 || xf[idx].write != write) begin
      fail($sformatf("%s done on port %0d for unknown tag %0d", write ? "write" : "read", p, tag));
      return;
    end
    if (write) begin
      if (xf[idx].resps != xf[idx].bursts)
        fail($sformatf(
             "write tag %0d done after %0d of %0d responses", tag, xf[idx].resps, xf[idx].bursts));
      check_write(idx);
    end else begin
      if (xf[idx].got != xf[idx].words)
        fail($sformatf("read tag %0d done after %0d of %0d words", tag, xf[idx].got, xf[idx].words
             ));
      for (int w = xf[idx].word; w < xf[idx].word + xf[idx].words; w++)
      owner[xf[idx].slot][w] = FREE;
    end
    xf[idx].done   = 1;
    active[p][tag] = FREE;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (x_rd_done[p]) complete(p, 0, int'(x_rd_done_tag[p*8+:8]));
        if (x_wr_done[p]) complete(p, 1, int'(x_wr_done_tag[p*8+:8]));
      end
    end
  end

  // set while the error phase clears captured errors under traffic
  bit auto_clear = 0;
  longint clear_edge = -10;

  // captured error against the first error the memory sent
  always @(posedge clk) begin
    u_mem.apply_clear();
    // the captured error of the clearing edge itself shows one cycle later
    if (rst_n && err_valid && !(u_mem.now >= clear_edge && u_mem.now <= clear_edge + 1)) begin
      if (!u_mem.err_seen) fail("error captured that the memory never sent");
      else if (longint'(err_addr) != u_mem.err_addr || err_resp != u_mem.err_resp ||
               err_write != u_mem.err_write)
        fail($sformatf(
             "captured error %h/%0d/%0d, first sent %h/%0d/%0d",
             err_addr,
             err_resp,
             err_write,
             u_mem.err_addr,
             u_mem.err_resp,
             u_mem.err_write
             ));
    end
  end

  // no port is ready in reset, checked from the second reset cycle
  logic was_reset = 1'b0;

  always @(posedge clk) begin
    was_reset <= !rst_n;
    if (!rst_n && was_reset && ((|x_ready) || d_rd_ready || d_wr_ready || spin_req_valid ||
                                spout_req_valid))
      fail("port ready or request valid in reset");
  end

  // idle in the first cycle after every reset
  always @(posedge clk) begin
    if (rst_n && was_reset && !idle) fail("not idle in the first cycle after reset");
  end

  // no transfer is taken during abort
  always @(posedge clk) begin
    if (rst_n && abort && (|x_ready)) fail("transfer port ready during abort");
  end

  // ---------------------------------------------------------------------
  // phases

  int    phase_pass = 0;
  int    phase_fail = 0;
  int    phase_errors;
  string phase_name;

  function automatic int open_count();
    int n = 0;
    for (int p = 0; p < 2; p++) for (int t = 0; t < 256; t++) if (active[p][t] != FREE) n++;
    return n;
  endfunction

  function automatic int total_errors();
    return errors + u_mem.errors + u_spad.errors;
  endfunction

  task automatic start_phase(string name);
    phase_name   = name;
    phase_errors = total_errors();
  endtask

  task automatic end_phase();
    int n = total_errors() - phase_errors;
    if (n == 0) begin
      phase_pass++;
      $display("PASS %s (AXI_DATA_W=%0d)", phase_name, AXI_DATA_W);
    end else begin
      phase_fail++;
      $display("FAIL %s (AXI_DATA_W=%0d): %0d errors", phase_name, AXI_DATA_W, n);
    end
  endtask

  task automatic step(int n);
    repeat (n) @(posedge clk);
  endtask

  // summary and exit status
  task automatic finish();
    $display(
        "%0d transfers, %0d descriptors, %0d records, %0d checks, %0d read beats, %0d write beats",
        xf.size(), desc_count, rec_count, checks, u_mem.r_beats, u_mem.w_beats);
    $display(
        "%0d interleaved read beats, %0d error responses, %0d errors captured, %0d reads in flight at most",
        u_mem.interleaved, u_mem.error_resps, captured, u_mem.max_reads);
    $display("%0d transfers cut short by abort or reset", cancelled);
    $display("%0d passed, %0d failed", phase_pass, phase_fail);
    if (phase_fail != 0) $fatal(1, "sm_dma unit bench failed");
    $finish;
  endtask

  // wait until every offered transfer has completed and the engine is idle
  task automatic drain(int limit);
    int t = 0;
    while ((left[0] > 0 || left[1] > 0 || x_valid != 0 || open_count() != 0 || desc_pend ||
            rec_pend || d_rd_valid || d_wr_valid || !idle || u_mem.busy_count() != 0) &&
           t < limit) begin
      @(posedge clk);
      t++;
    end
    if (t >= limit) begin
      fail($sformatf(
           "no progress after %0d cycles: %0d transfers open, idle %0d", limit, open_count(), idle
           ));
      // later phases cannot run on a hung engine
      end_phase();
      finish();
    end
  endtask

  // quiet point: the captured error must match the first one sent, then clear
  task automatic clear_errors();
    step(4);
    checks++;
    if (u_mem.err_seen) captured++;
    if (u_mem.err_seen && !err_valid) fail("memory sent an error that was not captured");
    if (!u_mem.err_seen && err_valid) fail("error captured without an error response");
    err_clear <= 1'b1;
    @(posedge clk);
    err_clear <= 1'b0;
    @(posedge clk);
    u_mem.clear_errors();
  endtask

  // The write engine holds new bursts while an error is captured, so the
  // error phase clears captured errors while traffic runs.

  initial begin
    forever begin
      @(posedge clk);
      if (auto_clear && err_valid) begin
        repeat (20 + rnd(200)) @(posedge clk);
        if (auto_clear) begin
          err_clear <= 1'b1;
          u_mem.clear_at = u_mem.now + 1;
          clear_edge = u_mem.now + 1;
          @(posedge clk);
          err_clear <= 1'b0;
        end
      end
    end
  end

  task automatic traffic(int per_port, int limit);
    left[0] = per_port;
    left[1] = per_port;
    drain(limit);
  endtask

  // forget transfers cut short by abort or reset
  task automatic forget();
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < 256; t++) begin
        if (active[p][t] >= 0) begin
          xf[active[p][t]].cancelled = 1;
          cancelled++;
        end
        if (!(x_valid[p] && t == pend[p].tag)) active[p][t] = FREE;
      end
    end
    for (int s = 0; s < 16; s++)
      for (int w = 0; w < WORDS; w++)
        if (owner[s][w] >= 0 || (owner[s][w] == -2 && !x_valid[0]) ||
            (owner[s][w] == -3 && !x_valid[1]))
          owner[s][w] = FREE;
    exp_ar.delete();
    exp_aw.delete();
    exp_aw_len.delete();
    for (int i = 0; i < IDS; i++) id_xfer[i] = FREE;
  endtask

  task automatic abort_run(int delay);
    int t;
    left[0] = 1000;
    left[1] = 1000;
    step(delay);
    abort <= 1'b1;
    left[0] = 0;
    left[1] = 0;
    ar_after_abort = 0;
    aw_after_abort = 0;
    // the descriptor port keeps working during abort
    step(150);
    desc_on = 0;
    t = 0;
    while ((!idle || u_mem.busy_count() != 0 || desc_pend || rec_pend) && t < 50000) begin
      @(posedge clk);
      t++;
    end
    checks++;
    if (t >= 50000) fail("not idle after abort");
    // a burst already in the address queue still counts as issued
    if (ar_after_abort > 2 || aw_after_abort > 2)
      fail($sformatf("%0d reads and %0d writes issued after abort", ar_after_abort, aw_after_abort
           ));
    step(20);
    checks++;
    if (!idle || u_mem.busy_count() != 0) fail("activity after idle during abort");
    forget();
    abort <= 1'b0;
    desc_on = 1;
    @(posedge clk);
  endtask

  // sustained rate with a fixed-latency memory that never stalls
  task automatic rate(bit write, output real beats_per_cycle);
    longint first = -1;
    longint last = 0;
    int beats = 0;
    int target;
    u_mem.ar_ready_pct = 100;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.r_valid_pct = 100;
    u_mem.b_valid_pct = 100;
    u_mem.lat_min = 300;
    u_mem.lat_max = 300;
    u_mem.beat_gap_max = 0;
    u_mem.in_order = 1;
    u_mem.stall_pct = 0;
    u_spad.in_ready_pct = 100;
    u_spad.out_ready_pct = 100;
    u_spad.stall_pct = 0;
    issue_pct = 100;
    max_words = WORDS;
    reads_only = !write;
    writes_only = write;
    desc_on = 0;
    target = 12 * WORDS * BPW;
    fixed_words = WORDS;
    left[0] = 12;
    left[1] = 0;
    while (beats < target) begin
      @(posedge clk);
      if (write ? (m_axi_wvalid && m_axi_wready) : (m_axi_rvalid && m_axi_rready)) begin
        if (first < 0) first = u_mem.now;
        last = u_mem.now;
        beats++;
      end
      if (u_mem.now > 4000000) break;
    end
    drain(200000);
    beats_per_cycle = (last > first) ? real'(beats - 1) / real'(last - first) : 0.0;
    reads_only = 0;
    writes_only = 0;
    fixed_words = 0;
    desc_on = 1;
  endtask

  task automatic default_knobs();
    u_mem.ar_ready_pct = 80;
    u_mem.aw_ready_pct = 80;
    u_mem.w_ready_pct = 80;
    u_mem.r_valid_pct = 85;
    u_mem.b_valid_pct = 85;
    u_mem.lat_min = 1;
    u_mem.lat_max = 340;
    u_mem.beat_gap_max = 3;
    u_mem.in_order = 0;
    u_mem.stall_pct = 1;
    u_spad.in_ready_pct = 70;
    u_spad.out_ready_pct = 70;
    u_spad.stall_pct = 1;
    issue_pct = 60;
    max_words = WORDS;
  endtask

  initial begin
    real r;
    longint unsigned s;
    s = SEED;
    void'($value$plusargs("seed=%d", s));
    rng = rng ^ (s * 64'h9E3779B97F4A7C15);
    if (rng == 0) rng = 1;
    u_mem.seed(s);
    u_spad.seed(s);
    for (int p = 0; p < 2; p++) begin
      left[p] = 0;
      next_tag[p] = 0;
      for (int t = 0; t < 256; t++) active[p][t] = FREE;
    end
    for (int sl = 0; sl < 16; sl++) for (int w = 0; w < WORDS; w++) owner[sl][w] = FREE;
    for (int i = 0; i < IDS; i++) id_xfer[i] = FREE;
    for (int sl = DEST_SLOTS; sl < 16; sl++) u_spad.fill(sl);
    abort = 1'b0;
    err_clear = 1'b0;
    default_knobs();

    // random transfers, descriptors and records
    start_phase("random traffic");
    rst_n = 1'b0;
    step(5);
    rst_n <= 1'b1;
    step(2);
    traffic(150, 3000000);
    clear_errors();
    checks++;
    if (err_valid) fail("error captured without injected errors");
    end_phase();

    // short transfers, maximum pressure on the ID pools and the tables
    start_phase("short transfers");
    max_words = 24;
    issue_pct = 100;
    traffic(400, 1000000);
    default_knobs();
    end_phase();

    // injected SLVERR and DECERR, cleared between rounds
    start_phase("error responses");
    for (int i = 0; i < 60; i++)
    u_mem.mark_bad(READ_BASE + 512 * longint'(rnd(int'(READ_SPAN / 512))), chance(50
                   ) ? 2'b10 : 2'b11);
    for (int i = 0; i < 300; i++)
    u_mem.mark_bad(READ_BASE + 512 * longint'(rnd(int'(READ_SPAN / 512 / 64))), 2'b10);
    bad_writes = 1;
    for (int round = 0; round < 6; round++) begin
      auto_clear = 1;
      traffic(40, 2000000);
      auto_clear = 0;
      step(300);
      clear_errors();
    end
    bad_writes = 0;
    desc_on = 0;
    drain(200000);
    u_mem.clear_bad();
    desc_on = 1;
    clear_errors();
    end_phase();

    // abort under traffic, then normal traffic again
    start_phase("abort");
    for (int i = 0; i < 4; i++) begin
      abort_run(200 + rnd(3000));
      traffic(30, 2000000);
    end
    clear_errors();
    end_phase();

    // reset under traffic, a transfer offered in the first cycle after it
    start_phase("reset");
    left[0] = 1000;
    left[1] = 1000;
    step(1500 + rnd(1000));
    rst_n <= 1'b0;
    left[0] = 0;
    left[1] = 0;
    step(1);
    forget();
    desc_pend = 0;
    rec_pend  = 0;
    u_mem.clear_errors();
    step(4);
    forget();
    left[0]   = 1;
    left[1]   = 1;
    issue_pct = 100;
    rst_n <= 1'b1;
    step(1);
    default_knobs();
    traffic(30, 2000000);
    clear_errors();
    end_phase();

    // A read error on the first transfer after a reset, then an abort. The
    // abort must finish with no write burst ever sent since the reset.
    start_phase("read error after reset");
    desc_on = 0;
    rst_n <= 1'b0;
    step(1);
    forget();
    desc_pend = 0;
    rec_pend  = 0;
    u_mem.clear_errors();
    step(4);
    rst_n <= 1'b1;
    step(4);
    checks++;
    if (!idle) fail("not idle 4 cycles after reset");

    reads_only = 1;
    issue_pct  = 100;
    left[0]    = 1;
    left[1]    = 0;
    do @(posedge clk); while (!x_valid[0]);
    for (longint g = pend[0].addr / 512; g <= (pend[0].addr + 32 * pend[0].words - 1) / 512; g++)
      u_mem.mark_bad(g * 512, 2'b10);
    begin
      int t = 0;
      while (!err_valid && t < 20000) begin
        @(posedge clk);
        t++;
      end
      checks++;
      if (!err_valid) fail("read error not captured");

      abort <= 1'b1;
      t = 0;
      while ((!idle || u_mem.busy_count() != 0) && t < 50000) begin
        @(posedge clk);
        t++;
      end
      checks++;
      if (t >= 50000) fail($sformatf("abort after a read error not idle after %0d cycles", t));
      step(20);
      checks++;
      if (!idle || u_mem.busy_count() != 0) fail("activity after idle during abort");
    end
    forget();
    abort <= 1'b0;
    @(posedge clk);
    u_mem.clear_bad();
    reads_only = 0;
    default_knobs();
    clear_errors();
    desc_on = 1;
    traffic(30, 2000000);
    clear_errors();
    end_phase();

    // sustained rate of both engines
    start_phase("read rate");
    rate(0, r);
    $display("read rate %.3f beats per cycle", r);
    checks++;
    if (r < 0.95) fail($sformatf("read rate %.3f below 0.95", r));
    end_phase();
    start_phase("write rate");
    rate(1, r);
    $display("write rate %.3f beats per cycle", r);
    checks++;
    if (r < 0.95) fail($sformatf("write rate %.3f below 0.95", r));
    end_phase();

    finish();
  end

endmodule
