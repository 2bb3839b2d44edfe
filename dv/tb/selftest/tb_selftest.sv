// Self-test of the bench BFMs and checker, without the DUT
module tb_selftest
  import sm_tb_pkg::*;
#(
    parameter int AXI_DATA_W = 256,
    parameter int MEM_WORDS_LOG2 = 16
);

  localparam int AXI_ADDR_W = 40;
  localparam int AXI_ID_W = 5;
  localparam int BYTES = AXI_DATA_W / 8;
  localparam int WORDS = AXI_DATA_W / 32;
  localparam longint unsigned PAGE = 4096;
  localparam window_t ERR_READS = '{lo: 'h8000, hi: 'h9000};
  localparam window_t SCRATCH = '{lo: 'h2_0000, hi: 'h3_0000};
  localparam window_t ERR_WRITES = '{lo: 'h3_0000, hi: 'h3_1000};
  localparam window_t SLOW_WRITES = '{lo: 'h3_1000, hi: 'h3_2000};
  localparam int unsigned ERR_AFTER = 3;
  localparam int unsigned SLOW_CYCLES = 3000;

  typedef struct {
    int unsigned           seq;
    int unsigned           id;
    longint unsigned       addr;
    int unsigned           len;
    int unsigned           beat;
    logic [1:0]            resp;
    longint unsigned       issue_cycle;
    bit                    slow;
    logic [AXI_DATA_W-1:0] data[$];
  } burst_t;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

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

  sm_axil_regs_model u_regs (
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
      .s_axil_rready(s_axil_rready)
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

  sm_tb_chk #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_ID_W  (AXI_ID_W)
  ) u_chk (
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
      .m_axi_rready(m_axi_rready)
  );

  bit                     failed;
  string                  violation;
  case_data               cs;
  bit              [31:0] image             [(1<<MEM_WORDS_LOG2)];

  // traffic state
  burst_t                 reads_open        [                  $];
  burst_t                 writes_open       [                  $];
  int unsigned            seq_next;
  bit                     issuing;
  int unsigned            err_reads_seen;
  int unsigned            err_writes_seen;

  // statistics
  int unsigned            beats_read;
  int unsigned            reads_reordered;
  int unsigned            reads_interleaved;
  int unsigned            writes_reordered;
  int unsigned            read_errors;
  int unsigned            write_errors;
  int unsigned            slow_writes;
  longint unsigned        latency_min;
  longint unsigned        latency_max;
  int unsigned            last_read_seq;
  bit                     last_read_open;

  function automatic void fail(string reason);
    failed = 1'b1;
    $display("[%0t] TB FAIL %s", $time, reason);
    $fatal(1);
  endfunction

  always @(posedge clk) begin
    if (!failed && u_mem.error_count != 0) fail({"memory: ", u_mem.first_error});
    if (!failed && u_axil.error_count != 0) fail({"axil: ", u_axil.first_error});
  end

  // progress line every N cycles with +heartbeat=N
  initial begin
    int unsigned period;
    if ($value$plusargs("heartbeat=%d", period) && period != 0)
      forever begin
        repeat (period) @(posedge clk);
        $display("[%0t] TB heartbeat: %0d reads and %0d writes open, memory holds %s", $time,
                 reads_open.size(), writes_open.size(), u_mem.outstanding_text());
      end
  end

  initial begin
    m_axi_awid = '0;
    m_axi_awaddr = '0;
    m_axi_awlen = '0;
    m_axi_awsize = '0;
    m_axi_awburst = '0;
    m_axi_awvalid = 1'b0;
    m_axi_wdata = '0;
    m_axi_wstrb = '0;
    m_axi_wlast = 1'b0;
    m_axi_wvalid = 1'b0;
    m_axi_bready = 1'b0;
    m_axi_arid = '0;
    m_axi_araddr = '0;
    m_axi_arlen = '0;
    m_axi_arsize = '0;
    m_axi_arburst = '0;
    m_axi_arvalid = 1'b0;
    m_axi_rready = 1'b0;
  end

  function automatic bit clash(longint unsigned addr, longint unsigned bytes, ref burst_t open[$]);
    foreach (open[i])
    if (addr < open[i].addr + longint'(open[i].len + 1) * BYTES && open[i].addr < addr + bytes)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic longint unsigned pick_addr(window_t window, int unsigned beats);
    longint unsigned pages;
    longint unsigned page;
    longint unsigned slots;
    pages = (window.hi - window.lo) / PAGE;
    page  = window.lo + PAGE * $urandom_range(int'(pages) - 1);
    slots = PAGE / BYTES - beats;
    return page + BYTES * $urandom_range(int'(slots));
  endfunction

  function automatic bit [1:0] expected_resp(bit write, longint unsigned addr, int unsigned beats);
    if (!write && overlaps(addr, longint'(beats) * BYTES, ERR_READS)) begin
      err_reads_seen++;
      if (err_reads_seen >= ERR_AFTER) return u_mem.err_resp;
    end
    if (write && overlaps(addr, longint'(beats) * BYTES, ERR_WRITES)) begin
      err_writes_seen++;
      if (err_writes_seen >= ERR_AFTER) return u_mem.err_resp;
    end
    return RESP_OKAY;
  endfunction

  task automatic issue_reads(int unsigned count);
    window_t whole;
    whole.lo = 0;
    whole.hi = 64'd4 << MEM_WORDS_LOG2;
    for (int unsigned i = 0; i < count && rst_n && !failed; i++) begin
      burst_t burst;
      while (reads_open.size() >= 32 && rst_n) @(posedge clk);
      burst.len = $urandom_range(15);
      forever begin
        burst.addr = $urandom_range(3) == 0 ? pick_addr(ERR_READS, burst.len + 1) :
            pick_addr(whole, burst.len + 1);
        if (!clash(burst.addr, longint'(burst.len + 1) * BYTES, writes_open) || !rst_n) break;
        @(posedge clk);
      end
      if (!rst_n) break;
      burst.id   = $urandom_range(31);
      burst.seq  = seq_next++;
      burst.beat = 0;
      // the range is taken from here on, so the write side keeps off it
      burst.resp = expected_resp(1'b0, burst.addr, burst.len + 1);
      reads_open.push_back(burst);
      m_axi_arid <= AXI_ID_W'(burst.id);
      m_axi_araddr <= burst.addr;
      m_axi_arlen <= 8'(burst.len);
      m_axi_arsize <= 3'($clog2(BYTES));
      m_axi_arburst <= 2'd1;
      m_axi_arvalid <= 1'b1;
      forever begin
        @(posedge clk);
        if ((m_axi_arvalid && m_axi_arready) || !rst_n) break;
      end
      m_axi_arvalid <= 1'b0;
      if (!rst_n) break;
      foreach (reads_open[j]) if (reads_open[j].seq == burst.seq) reads_open[j].issue_cycle = cycle;
      repeat ($urandom_range(3, 1)) @(posedge clk);
    end
  endtask

  task automatic receive_reads();
    forever begin
      m_axi_rready <= $urandom_range(99) >= 15;
      @(posedge clk);
      if (!rst_n) break;
      if (m_axi_rvalid && m_axi_rready) begin
        int index;
        longint unsigned base;
        index = -1;
        foreach (reads_open[i])
        if (reads_open[i].id == m_axi_rid) begin
          index = i;
          break;
        end
        if (index < 0) fail($sformatf("read data with id %0d and no open read", m_axi_rid));
        else begin
          base = reads_open[index].addr + longint'(reads_open[index].beat) * BYTES;
          if (m_axi_rresp != reads_open[index].resp)
            fail($sformatf(
                 "read at 0x%0h: resp %0d, expected %0d", base, m_axi_rresp, reads_open[index].resp
                 ));
          if (m_axi_rlast != (reads_open[index].beat == reads_open[index].len))
            fail($sformatf(
                 "read at 0x%0h: RLAST %0d on beat %0d of %0d",
                 base,
                 m_axi_rlast,
                 reads_open[index].beat,
                 reads_open[index].len + 1
                 ));
          if (m_axi_rresp == RESP_OKAY)
            for (int w = 0; w < WORDS; w++)
            if (m_axi_rdata[32*w+:32] != image[(base>>2)+w])
              fail($sformatf(
                   "read word 0x%0h: 0x%08h, expected 0x%08h",
                   base + 4 * w,
                   m_axi_rdata[32*w+:32],
                   image[(base>>2)+w]
                   ));
          if (reads_open[index].beat == 0) begin
            longint unsigned latency;
            latency = cycle - reads_open[index].issue_cycle;
            if (latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
            if (index != 0) reads_reordered++;
            if (m_axi_rresp != RESP_OKAY) read_errors++;
          end
          if (last_read_open && last_read_seq != reads_open[index].seq) reads_interleaved++;
          beats_read++;
          reads_open[index].beat++;
          last_read_seq  = reads_open[index].seq;
          last_read_open = reads_open[index].beat <= reads_open[index].len;
          if (!last_read_open) reads_open.delete(index);
        end
      end
      if (!issuing && reads_open.size() == 0) break;
    end
    m_axi_rready <= 1'b0;
  endtask

  task automatic issue_writes(int unsigned count);
    for (int unsigned i = 0; i < count && rst_n && !failed; i++) begin
      burst_t burst;
      window_t window;
      int unsigned choice;
      bit data_first;
      while (writes_open.size() >= 32 && rst_n) @(posedge clk);
      choice = $urandom_range(9);
      window = choice < 7 ? SCRATCH : (choice < 9 ? ERR_WRITES : SLOW_WRITES);
      burst.len = $urandom_range(15);
      forever begin
        burst.addr = pick_addr(window, burst.len + 1);
        if (!rst_n || !(clash(
                burst.addr, longint'(burst.len + 1) * BYTES, reads_open
            ) || clash(
                burst.addr, longint'(burst.len + 1) * BYTES, writes_open
            )))
          break;
        @(posedge clk);
      end
      if (!rst_n) break;
      burst.id   = $urandom_range(31);
      burst.seq  = seq_next++;
      burst.slow = window == SLOW_WRITES;
      burst.data.delete();
      for (int unsigned b = 0; b <= burst.len; b++) begin
        logic [AXI_DATA_W-1:0] beat;
        for (int w = 0; w < WORDS; w++) beat[32*w+:32] = $urandom;
        burst.data.push_back(beat);
      end
      burst.resp = expected_resp(1'b1, burst.addr, burst.len + 1);
      writes_open.push_back(burst);
      data_first = $urandom_range(4) == 0;
      for (int phase = 0; phase < 2 && rst_n; phase++) begin
        if ((phase == 0) != data_first) begin
          m_axi_awid <= AXI_ID_W'(burst.id);
          m_axi_awaddr <= burst.addr;
          m_axi_awlen <= 8'(burst.len);
          m_axi_awsize <= 3'($clog2(BYTES));
          m_axi_awburst <= 2'd1;
          m_axi_awvalid <= 1'b1;
          forever begin
            @(posedge clk);
            if ((m_axi_awvalid && m_axi_awready) || !rst_n) break;
          end
          m_axi_awvalid <= 1'b0;
          foreach (writes_open[j])
          if (writes_open[j].seq == burst.seq) writes_open[j].issue_cycle = cycle;
        end else begin
          // valid stays up over the beats of a burst
          m_axi_wvalid <= 1'b1;
          for (int unsigned b = 0; b <= burst.len && rst_n; b++) begin
            m_axi_wdata <= burst.data[b];
            m_axi_wstrb <= '1;
            m_axi_wlast <= b == burst.len;
            forever begin
              @(posedge clk);
              if ((m_axi_wvalid && m_axi_wready) || !rst_n) break;
            end
          end
          m_axi_wvalid <= 1'b0;
        end
      end
      repeat ($urandom_range(3, 1)) @(posedge clk);
    end
  endtask

  task automatic receive_writes();
    forever begin
      m_axi_bready <= $urandom_range(99) >= 15;
      @(posedge clk);
      if (!rst_n) break;
      if (m_axi_bvalid && m_axi_bready) begin
        int index;
        index = -1;
        foreach (writes_open[i])
        if (writes_open[i].id == m_axi_bid) begin
          index = i;
          break;
        end
        if (index < 0) fail($sformatf("write response with id %0d and no open write", m_axi_bid));
        else begin
          if (m_axi_bresp != writes_open[index].resp)
            fail($sformatf(
                 "write at 0x%0h: resp %0d, expected %0d",
                 writes_open[index].addr,
                 m_axi_bresp,
                 writes_open[index].resp
                 ));
          if (writes_open[index].slow) begin
            if (cycle - writes_open[index].issue_cycle < SLOW_CYCLES)
              fail($sformatf(
                   "slow write answered after %0d cycles", cycle - writes_open[index].issue_cycle));
            slow_writes++;
          end
          if (m_axi_bresp == RESP_OKAY) begin
            for (int unsigned b = 0; b <= writes_open[index].len; b++)
            for (int w = 0; w < WORDS; w++)
            image[((writes_open[index].addr + longint'(b) * BYTES) >> 2) + w] =
                    writes_open[index].data[b][32 * w +: 32];
          end else begin
            write_errors++;
          end
          if (index != 0) writes_reordered++;
          writes_open.delete(index);
        end
      end
      if (!issuing && writes_open.size() == 0) break;
    end
    m_axi_bready <= 1'b0;
  endtask

  task automatic traffic(int unsigned reads, int unsigned writes);
    issuing = 1'b1;
    fork
      begin
        fork
          issue_reads(reads);
          issue_writes(writes);
        join
        issuing = 1'b0;
      end
      receive_reads();
      receive_writes();
    join
    reads_open.delete();
    writes_open.delete();
    last_read_open = 1'b0;
  endtask

  task automatic check_words(string file, int unsigned expected_mismatches);
    check_word_t words[$];
    string reason;
    int unsigned mismatches;
    reason = read_check_file(cs.path(file), words);
    if (reason != "") fail(reason);
    mismatches = 0;
    foreach (words[i])
      if (((u_mem.mem[words[i].word[MEM_WORDS_LOG2-1:0]] ^ words[i].data) & words[i].mask) != 0)
        mismatches++;
    if (mismatches != expected_mismatches)
      fail($sformatf("%s: %0d mismatches, expected %0d", file, mismatches, expected_mismatches));
    $display("TB %s: %0d words, %0d mismatches as expected", file, words.size(), mismatches);
  endtask

  // A single protocol violation that the checker or the memory must catch
  task automatic violate(string name);
    $display("[%0t] TB violation %s", $time, name);
    m_axi_arid <= '0;
    m_axi_arsize <= 3'($clog2(BYTES));
    m_axi_arburst <= 2'd1;
    m_axi_arlen <= 8'd3;
    m_axi_araddr <= SCRATCH.lo;
    m_axi_awid <= '0;
    m_axi_awsize <= 3'($clog2(BYTES));
    m_axi_awburst <= 2'd1;
    m_axi_awlen <= 8'd3;
    m_axi_awaddr <= SCRATCH.lo;
    if (name == "len") begin
      m_axi_arlen   <= 8'd16;
      m_axi_arvalid <= 1'b1;
    end else if (name == "cross4k") begin
      m_axi_araddr  <= SCRATCH.lo + PAGE - BYTES;
      m_axi_arvalid <= 1'b1;
    end else if (name == "size") begin
      m_axi_arsize  <= 3'd2;
      m_axi_arvalid <= 1'b1;
    end else if (name == "drop_valid") begin
      u_mem.stall_pct = 90;
      m_axi_arvalid <= 1'b1;
      forever begin
        @(posedge clk);
        if (!m_axi_arready) break;
      end
      m_axi_arvalid <= 1'b0;
    end else if (name == "wlast" || name == "strobe") begin
      m_axi_awvalid <= 1'b1;
      forever begin
        @(posedge clk);
        if (m_axi_awready) break;
      end
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid  <= 1'b1;
      for (int b = 0; b < 4; b++) begin
        m_axi_wdata <= '0;
        m_axi_wstrb <= (name == "strobe" && b == 1) ? '0 : '1;
        m_axi_wlast <= name == "wlast" ? b == 2 : b == 3;
        forever begin
          @(posedge clk);
          if (m_axi_wready) break;
        end
      end
      m_axi_wvalid <= 1'b0;
    end else if (name == "raw") begin
      u_mem.blat_min = 200;
      u_mem.blat_max = 200;
      m_axi_awvalid <= 1'b1;
      forever begin
        @(posedge clk);
        if (m_axi_awready) break;
      end
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid  <= 1'b1;
      for (int b = 0; b < 4; b++) begin
        m_axi_wstrb <= '1;
        m_axi_wlast <= b == 3;
        forever begin
          @(posedge clk);
          if (m_axi_wready) break;
        end
      end
      m_axi_wvalid  <= 1'b0;
      m_axi_arvalid <= 1'b1;
    end else if (name == "window") begin
      m_axi_awaddr  <= 'h3_8000;
      m_axi_awvalid <= 1'b1;
    end else begin
      fail({"unknown violation ", name});
    end
    repeat (300) @(posedge clk);
    fail({"violation not detected: ", name});
  endtask

  initial begin
    string case_dir;
    int unsigned seed;
    int unsigned reads;
    int unsigned writes;
    string reason;
    bit [31:0] last_written[int unsigned];
    logic [31:0] data;
    logic [1:0] resp;

    failed = 1'b0;
    rst_n  = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("case=%s", case_dir)) fail("+case=DIR is required");
    if (!$value$plusargs("violate=%s", violation)) violation = "";
    if (!$value$plusargs("reads=%d", reads)) reads = 1500;
    if (!$value$plusargs("writes=%d", writes)) writes = 600;

    cs = new(case_dir);
    reason = cs.load();
    if (reason != "") fail(reason);
    if (cs.get("mem_words_log2", 0) != MEM_WORDS_LOG2)
      fail("case memory size differs from the bench");
    if (cs.wr_windows.size() != 3) fail("case.cfg: expected three writable windows");
    if (cs.get("err_wr_lo_hex", 0) != ERR_WRITES.lo)
      fail("case.cfg: err_wr_lo_hex not read as hex");
    u_mem.words_log2 = MEM_WORDS_LOG2;
    u_mem.wr_windows = cs.wr_windows;
    u_mem.load(cs.path("mem.hex"));
    image = u_mem.mem;
    check_words("check.hex", 0);
    check_words("check_bad.hex", 1);

    u_mem.err_rd_enable = 1'b1;
    u_mem.err_rd_window = ERR_READS;
    u_mem.err_wr_enable = 1'b1;
    u_mem.err_wr_window = ERR_WRITES;
    u_mem.err_after = ERR_AFTER;
    u_mem.bdelay_enable = 1'b1;
    u_mem.bdelay_window = SLOW_WRITES;
    u_mem.bdelay_cycles = SLOW_CYCLES;
    latency_min = '1;
    latency_max = 0;

    // register script, starting in the first cycle out of reset
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    u_axil.read(16'h0000, data, resp);
    if (resp !== RESP_OKAY || data !== 32'h0) fail("first read out of reset");
    foreach (cs.regs[i]) begin
      u_axil.write(cs.regs[i].addr[15:0], cs.regs[i].data, RESP_OKAY);
      last_written[cs.regs[i].addr] = cs.regs[i].data;
    end
    foreach (last_written[addr]) begin
      u_axil.read(addr[15:0], data, resp);
      if (resp !== RESP_OKAY || data !== last_written[addr])
        fail($sformatf(
             "register 0x%04h reads 0x%08h resp %0d, wrote 0x%08h",
             addr,
             data,
             resp,
             last_written[addr]
             ));
    end
    u_axil.write(16'hF000, 32'h1, RESP_SLVERR);
    u_axil.write(16'hF004, 32'h1, RESP_OKAY);
    if (u_axil.error_count != 1) fail("axil master missed a wrong write response");
    u_axil.error_count = 0;
    $display("TB register script: %0d writes, %0d reads", u_regs.writes, u_regs.reads);

    if (violation != "") violate(violation);

    // random traffic
    traffic(reads, writes);
    $display(
        "TB traffic: %0d read beats, %0d reads reordered, %0d interleaved, %0d writes reordered",
        beats_read, reads_reordered, reads_interleaved, writes_reordered);
    $display("TB traffic: latency %0d to %0d, %0d read errors, %0d write errors, %0d slow writes",
             latency_min, latency_max, read_errors, write_errors, slow_writes);
    if (reads_reordered == 0 || reads_interleaved == 0 || writes_reordered == 0)
      fail("memory returned everything in order");
    if (latency_min < u_mem.lat_min) fail("read faster than lat_min");
    if (reads >= 500 && latency_max < u_mem.lat_max * 4 / 5)
      fail("read latency never reached its tail");
    if (read_errors == 0 || write_errors == 0 || slow_writes == 0)
      fail("error or delay windows not hit");

    // reset with bursts in flight
    fork
      traffic(200, 100);
      begin
        repeat (300) @(posedge clk);
        rst_n <= 1'b0;
        repeat (5) @(posedge clk);
      end
    join_any
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    if (u_mem.outstanding() != 0) fail({"bursts survived reset: ", u_mem.outstanding_text()});
    rst_n <= 1'b1;
    err_reads_seen = 0;
    err_writes_seen = 0;
    u_mem.err_rd_matches = 0;
    u_mem.err_wr_matches = 0;
    image = u_mem.mem;
    traffic(100, 50);

    if (!failed) begin
      $display("[%0t] TB PASS", $time);
      $finish;
    end
  end

endmodule
