// AXI4 memory slave for the sm_dma unit bench.
module tb_dma_mem #(
    parameter AXI_DATA_W = 256,
    parameter AXI_ADDR_W = 40,
    parameter AXI_ID_W   = 5
) (
    input                         clk,
    input                         rst_n,
    input      [    AXI_ID_W-1:0] awid,
    input      [  AXI_ADDR_W-1:0] awaddr,
    input      [             7:0] awlen,
    input      [             2:0] awsize,
    input      [             1:0] awburst,
    input                         awvalid,
    output reg                    awready,
    input      [  AXI_DATA_W-1:0] wdata,
    input      [AXI_DATA_W/8-1:0] wstrb,
    input                         wlast,
    input                         wvalid,
    output reg                    wready,
    output reg [    AXI_ID_W-1:0] bid,
    output reg [             1:0] bresp,
    output reg                    bvalid,
    input                         bready,
    input      [    AXI_ID_W-1:0] arid,
    input      [  AXI_ADDR_W-1:0] araddr,
    input      [             7:0] arlen,
    input      [             2:0] arsize,
    input      [             1:0] arburst,
    input                         arvalid,
    output reg                    arready,
    output reg [    AXI_ID_W-1:0] rid,
    output reg [  AXI_DATA_W-1:0] rdata,
    output reg [             1:0] rresp,
    output reg                    rlast,
    output reg                    rvalid,
    input                         rready
);

  localparam IDS = 1 << AXI_ID_W;
  localparam BEAT_BYTES = AXI_DATA_W / 8;
  localparam [2:0] SIZE = (AXI_DATA_W == 128) ? 3'd4 : 3'd5;
  localparam GRANULE = 512;

  // knobs, set by the test
  int ar_ready_pct = 80;
  int aw_ready_pct = 80;
  int w_ready_pct = 80;
  int r_valid_pct = 85;
  int b_valid_pct = 85;
  int lat_min = 1;
  int lat_max = 320;
  int beat_gap_max = 3;
  bit in_order = 0;
  int stall_pct = 1;
  int stall_max = 40;

  // statistics and findings
  int errors = 0;
  int r_beats = 0;
  int w_beats = 0;
  int ar_bursts = 0;
  int aw_bursts = 0;
  int interleaved = 0;
  int error_resps = 0;
  int max_reads = 0;

  // first error response since clear_errors()
  bit err_seen = 0;
  longint err_addr = 0;
  bit [1:0] err_resp = 0;
  bit err_write = 0;

  // memory and injected errors
  logic [AXI_DATA_W-1:0] mem[longint];
  bit [1:0] bad[longint];

  // xorshift generator of the model
  longint unsigned rng = 64'h9E3779B97F4A7C15;

  function automatic int unsigned rnd(int unsigned n);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return (n == 0) ? 0 : int'(rng % n);
  endfunction

  function automatic bit chance(int pct);
    return rnd(100) < pct;
  endfunction

  // ready draw with occasional long stalls
  int ar_stall = 0;
  int aw_stall = 0;
  int w_stall = 0;

  function automatic bit ready(ref int stall, input int pct);
    if (stall > 0) begin
      stall--;
      return 0;
    end
    if (rnd(1000) < stall_pct * 10) begin
      stall = 1 + rnd(stall_max);
      return 0;
    end
    return chance(pct);
  endfunction

  function automatic void seed(longint unsigned s);
    rng = s ^ 64'hD1B54A32D192ED03;
    if (rng == 0) rng = 1;
  endfunction

  // initial content of a beat that was never written
  function automatic logic [AXI_DATA_W-1:0] pattern(longint a);
    logic [AXI_DATA_W-1:0] v;
    longint unsigned x;
    for (int i = 0; i < AXI_DATA_W / 32; i++) begin
      x = longint'(a) + 4 * i;
      x = x * 64'hBF58476D1CE4E5B9 + 64'h94D049BB133111EB;
      x = x ^ (x >> 29);
      v[i*32+:32] = x[31:0] ^ x[63:32];
    end
    return v;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] peek(longint a);
    if (mem.exists(a)) return mem[a];
    return pattern(a);
  endfunction

  function automatic void mark_bad(longint a, bit [1:0] resp);
    bad[a/GRANULE] = resp;
  endfunction

  function automatic bit [1:0] resp_at(longint a);
    if (bad.exists(a / GRANULE)) return bad[a/GRANULE];
    return 2'b00;
  endfunction

  function automatic void clear_bad();
    bad.delete();
  endfunction

  function automatic void clear_errors();
    err_seen = 0;
  endfunction

  // a clear that takes effect at clock edge clear_at, as err_clear does in
  // the design: an error noted at that edge is kept
  longint clear_at = -1;

  // The design registers a response before it captures its error, so an
  // error sent in the cycle before the clear edge is still captured after it.
  localparam int CAPTURE_DELAY = 1;
  longint    recent_time [$];
  longint    recent_addr [$];
  bit  [1:0] recent_resp [$];
  bit        recent_write[$];

  function automatic void apply_clear();
    if (clear_at >= 0 && now >= clear_at) begin
      err_seen = 0;
      foreach (recent_time[i]) begin
        if (!err_seen && recent_time[i] >= clear_at - CAPTURE_DELAY) begin
          err_seen  = 1;
          err_addr  = recent_addr[i];
          err_resp  = recent_resp[i];
          err_write = recent_write[i];
        end
      end
      clear_at = -1;
    end
  endfunction

  function automatic void note_error(longint a, bit [1:0] resp, bit write);
    apply_clear();
    if (resp[1]) begin
      while (recent_time.size() != 0 && recent_time[0] < now - 4) begin
        void'(recent_time.pop_front());
        void'(recent_addr.pop_front());
        void'(recent_resp.pop_front());
        void'(recent_write.pop_front());
      end
      recent_time.push_back(now);
      recent_addr.push_back(a);
      recent_resp.push_back(resp);
      recent_write.push_back(write);
    end
    if (resp[1] && !err_seen) begin
      err_seen  = 1;
      err_addr  = a;
      err_resp  = resp;
      err_write = write;
    end
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("%0t mem: %s", $time, msg);
  endfunction

  // burst rules shared by both directions
  function automatic void check_burst(string ch, longint a, int len, bit [2:0] size,
                                      bit [1:0] burst);
    if (len > 16) fail($sformatf("%s burst of %0d beats", ch, len));
    if (size != SIZE) fail($sformatf("%s size %0d", ch, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", ch, burst));
    if (a % BEAT_BYTES != 0) fail($sformatf("%s address %h not beat aligned", ch, a));
    if ((a / 4096) != ((a + len * BEAT_BYTES - 1) / 4096))
      fail($sformatf("%s burst at %h of %0d beats crosses 4 KiB", ch, a, len));
  endfunction

  // ---------------------------------------------------------------------
  // read side

  bit     rb_busy      [IDS];
  longint rb_addr      [IDS];
  int     rb_len       [IDS];
  int     rb_beat      [IDS];
  longint rb_time      [IDS];
  int     rb_order     [  $];
  int     prev_rid = 0;
  longint now = 0;

  always @(posedge clk) now <= now + 1;

  function automatic int pick_read();
    int start;
    int id;
    if (in_order) begin
      if (rb_order.size() == 0) return -1;
      id = rb_order[0];
      return (rb_time[id] <= now) ? id : -1;
    end
    start = rnd(IDS);
    for (int i = 0; i < IDS; i++) begin
      id = (start + i) % IDS;
      if (rb_busy[id] && rb_time[id] <= now) return id;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int id;
    longint a;
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      for (int i = 0; i < IDS; i++) rb_busy[i] = 0;
      rb_order.delete();
    end else begin
      // address
      if (arvalid && arready) begin
        ar_bursts++;
        check_burst("AR", longint'(araddr), int'(arlen) + 1, arsize, arburst);
        if (rb_busy[arid]) fail($sformatf("AR reuses busy ID %0d", arid));
        rb_busy[arid] = 1;
        rb_addr[arid] = longint'(araddr);
        rb_len[arid]  = int'(arlen) + 1;
        rb_beat[arid] = 0;
        rb_time[arid] = now + lat_min + rnd(lat_max - lat_min + 1);
        rb_order.push_back(int'(arid));
        if (rb_order.size() > max_reads) max_reads = rb_order.size();
      end
      arready <= ready(ar_stall, ar_ready_pct);

      // data
      if (rvalid && rready) begin
        r_beats++;
        id = int'(rid);
        if (rb_beat[id] != 0 && prev_rid != id && rb_busy[prev_rid]) interleaved++;
        prev_rid = id;
        if (rresp[1]) error_resps++;
        note_error(rb_addr[id], rresp, 1'b0);
        rb_beat[id]++;
        if (rb_beat[id] == rb_len[id]) begin
          rb_busy[id] = 0;
          if (in_order) void'(rb_order.pop_front());
          else begin
            foreach (rb_order[k])
            if (rb_order[k] == id) begin
              rb_order.delete(k);
              break;
            end
          end
        end else begin
          rb_time[id] = now + rnd(beat_gap_max + 1);
        end
      end
      if (!rvalid || rready) begin
        id = chance(r_valid_pct) ? pick_read() : -1;
        if (id >= 0) begin
          a = rb_addr[id] + rb_beat[id] * BEAT_BYTES;
          rvalid <= 1'b1;
          rid    <= id[AXI_ID_W-1:0];
          rdata  <= peek(a);
          rresp  <= resp_at(a);
          rlast  <= (rb_beat[id] == rb_len[id] - 1);
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // write side

  bit           wb_busy    [IDS];
  int           aw_id      [  $];
  longint       aw_addr    [  $];
  int           aw_len     [  $];
  int           w_beat = 0;
  bit     [1:0] w_resp = 0;
  bit           b_pend     [IDS];
  bit     [1:0] b_resp     [IDS];
  longint       b_addr     [IDS];
  longint       b_time     [IDS];

  function automatic int pick_resp();
    int start;
    int id;
    start = rnd(IDS);
    for (int i = 0; i < IDS; i++) begin
      id = (start + i) % IDS;
      if (b_pend[id] && b_time[id] <= now) return id;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int id;
    longint a;
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      for (int i = 0; i < IDS; i++) begin
        wb_busy[i] = 0;
        b_pend[i]  = 0;
      end
      aw_id.delete();
      aw_addr.delete();
      aw_len.delete();
      w_beat = 0;
      w_resp = 0;
    end else begin
      // address
      if (awvalid && awready) begin
        aw_bursts++;
        check_burst("AW", longint'(awaddr), int'(awlen) + 1, awsize, awburst);
        if (wb_busy[awid]) fail($sformatf("AW reuses busy ID %0d", awid));
        wb_busy[awid] = 1;
        aw_id.push_back(int'(awid));
        aw_addr.push_back(longint'(awaddr));
        aw_len.push_back(int'(awlen) + 1);
      end
      awready <= ready(aw_stall, aw_ready_pct);

      // data
      if (wvalid && wready) begin
        w_beats++;
        if (aw_id.size() == 0) begin
          fail("W beat without an accepted AW");
        end else begin
          a = aw_addr[0] + w_beat * BEAT_BYTES;
          if (wstrb != {(AXI_DATA_W / 8) {1'b1}}) fail("partial strobes");
          mem[a] = wdata;
          if (resp_at(a) > w_resp) w_resp = resp_at(a);
          w_beat++;
          if (wlast != (w_beat == aw_len[0]))
            fail($sformatf("wlast %0d on beat %0d of %0d", wlast, w_beat, aw_len[0]));
          if (w_beat == aw_len[0]) begin
            id = aw_id[0];
            b_pend[id] = 1;
            b_resp[id] = w_resp;
            b_addr[id] = aw_addr[0];
            b_time[id] = now + lat_min + rnd(lat_max - lat_min + 1);
            void'(aw_id.pop_front());
            void'(aw_addr.pop_front());
            void'(aw_len.pop_front());
            w_beat = 0;
            w_resp = 0;
          end
        end
      end
      // this slave takes data only for an accepted address, as AXI allows
      wready <= ready(w_stall, w_ready_pct) && (aw_id.size() != 0);

      // responses
      if (bvalid && bready) begin
        id = int'(bid);
        if (bresp[1]) error_resps++;
        note_error(b_addr[id], bresp, 1'b1);
        wb_busy[id] = 0;
      end
      if (!bvalid || bready) begin
        id = chance(b_valid_pct) ? pick_resp() : -1;
        if (id >= 0) begin
          bvalid <= 1'b1;
          bid    <= id[AXI_ID_W-1:0];
          bresp  <= b_resp[id];
          b_pend[id] = 0;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // master-side stability: a VALID stays up with the same payload until taken

  logic                           ar_hold;
  logic                           aw_hold;
  logic                           w_hold;
  logic [AXI_ID_W+AXI_ADDR_W+7:0] ar_last;
  logic [AXI_ID_W+AXI_ADDR_W+7:0] aw_last;
  logic [           AXI_DATA_W:0] w_last;

  logic                           was_reset = 1'b0;

  always @(posedge clk) begin
    was_reset <= !rst_n;
    if (!rst_n) begin
      ar_hold <= 1'b0;
      aw_hold <= 1'b0;
      w_hold  <= 1'b0;
      // the first reset edge may still see values from before reset
      if (was_reset && (arvalid || awvalid || wvalid || rready || bready))
        fail("VALID or READY high in reset");
    end else begin
      if (ar_hold && (!arvalid || {arid, araddr, arlen} != ar_last))
        fail("AR changed before ready");
      if (aw_hold && (!awvalid || {awid, awaddr, awlen} != aw_last))
        fail("AW changed before ready");
      if (w_hold && (!wvalid || {wlast, wdata} != w_last)) fail("W changed before ready");
      ar_hold <= arvalid && !arready;
      aw_hold <= awvalid && !awready;
      w_hold  <= wvalid && !wready;
      ar_last <= {arid, araddr, arlen};
      aw_last <= {awid, awaddr, awlen};
      w_last  <= {wlast, wdata};
    end
  end

  // outstanding bursts, for the idle check
  function automatic int busy_count();
    int n = 0;
    for (int i = 0; i < IDS; i++) n += rb_busy[i] + wb_busy[i];
    return n;
  endfunction

endmodule
