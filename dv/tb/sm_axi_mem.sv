// AXI4 memory slave BFM with random latency, reordering and error injection
module sm_axi_mem
  import sm_tb_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int ADDR_W = 40,
    parameter int ID_W = 5,
    parameter int MEM_WORDS_LOG2 = 24
) (
    input logic clk,
    input logic rst_n,

    input  logic [    ID_W-1:0] s_axi_awid,
    input  logic [  ADDR_W-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [  DATA_W-1:0] s_axi_wdata,
    input  logic [DATA_W/8-1:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [    ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    input  logic [    ID_W-1:0] s_axi_arid,
    input  logic [  ADDR_W-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic [    ID_W-1:0] s_axi_rid,
    output logic [  DATA_W-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready
);

  localparam int BYTES = DATA_W / 8;
  localparam int WORDS = DATA_W / 32;
  localparam longint unsigned PAGE = 4096;
  localparam int MAX_BEATS = 16;
  localparam longint unsigned LOW_WORDS = 64'd1 << MEM_WORDS_LOG2;
  localparam int PAGE_WORDS = 1024;
  localparam int unsigned WRITES_AFTER_ERROR = 3;
  localparam int unsigned READS_AFTER_ERROR = 4;

  typedef struct {
    int unsigned     seq;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_cycle;
    logic [1:0]      resp;
    // beat that carries the error response, zero for writes
    int unsigned     err_at;
    longint unsigned valid_cycle;
    bit              record;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
    logic              last;
  } beat_t;

  typedef struct {
    bit              write;
    longint unsigned addr;
    int unsigned     beat;
    longint unsigned cycle;
  } error_event_t;

  // The low 2^MEM_WORDS_LOG2 words are one array. Above it, 4 KiB pages are
  // allocated on their first write, so any 40-bit address can be used.
  bit              [31:0] mem                  [(1<<MEM_WORDS_LOG2)];
  typedef bit [31:0] page_t[PAGE_WORDS];
  page_t                  high_pages           [longint unsigned];
  int unsigned            high_page_limit;
  // pages past the case's words that were loaded or written, zeros included
  bit                     touched              [longint unsigned];
  // with +addr_high=H every address must carry H in bits 39:32, which are then dropped
  bit                     high_enable;
  bit              [ 7:0] high_bits;
  // words the case uses from address 0; a burst past them must hit a touched page
  int unsigned            words_log2;

  // timing knobs
  int unsigned            lat_min;
  int unsigned            lat_max;
  int unsigned            blat_min;
  int unsigned            blat_max;
  int unsigned            stall_pct;
  bit                     interleave;
  // read bursts and write responses go out in the order their addresses were taken
  bit                     in_order;

  // error injection
  bit                     err_rd_enable;
  window_t                err_rd_window;
  bit                     err_wr_enable;
  window_t                err_wr_window;
  logic            [ 1:0] err_resp;
  int unsigned            err_after;
  int unsigned            err_rd_matches;
  int unsigned            err_wr_matches;
  // A read error goes on this beat only, or on the last beat of a shorter
  // burst. A negative value puts it on every beat.
  int                     err_beat;
  logic            [ 1:0] err_wr_resp;
  // Error bursts wait while err_hold is set. With err_pair set, the first
  // read beat and the first write response with an error go out together.
  bit                     err_hold;
  bit                     err_pair;

  // A write address in this window waits for its data beats, so that its
  // response can come back right after the address handshake
  bit                     aw_hold_enable;
  window_t                aw_hold_window;
  int unsigned            aw_hold_cycles;

  // slow write responses
  bit                     bdelay_enable;
  window_t                bdelay_window;
  int unsigned            bdelay_cycles;

  // address map known to the bench
  window_t                wr_windows           [                  $];
  bit                     cmd_ring_enable;
  window_t                cmd_ring;
  bit                     cpl_ring_enable;
  window_t                cpl_ring;

  // Output region of a command that may fail. After the command's first
  // error handshake, bursts first presented before its record are counted.
  bit                     watch_enable;
  window_t                watch_window;
  bit              [31:0] watch_old            [longint unsigned];
  check_word_t            watch_new            [longint unsigned];
  bit                     command_error_seen;
  error_event_t           command_error;
  bit                     command_record_seen;
  int unsigned            writes_after_error;
  int unsigned            reads_after_error;

  // traffic counters, cleared by the bench between phases
  int unsigned            ar_count;
  int unsigned            aw_count;
  int unsigned            ar_cmd_count;
  int unsigned            aw_cpl_count;
  int unsigned            aw_watch_count;
  int unsigned            b_cpl_count;
  longint unsigned        record_aw_cycle;
  // CYCLES each record must carry: first cycle of the descriptor fetch
  // request to first cycle of the record write request, by record address
  longint unsigned        record_cycles        [longint unsigned];
  int unsigned            record_fetch         [longint unsigned];
  longint unsigned        fetch_valid_cycle;
  int unsigned            fetches;
  longint unsigned        last_handshake_cycle;
  error_event_t           error_events         [                  $];
  // data of write bursts answered with an error, by byte address
  bit              [31:0] refused_words        [longint unsigned];

  int unsigned            error_count;
  string                  first_error;
  bit                     verbose;

  longint unsigned        cycle;
  int unsigned            seq_next;

  burst_t                 rd_q                 [                  $];
  burst_t                 aw_q                 [                  $];
  burst_t                 b_q                  [                  $];
  beat_t                  w_q                  [                  $];

  bit                     r_busy;
  int unsigned            r_seq;
  bit                     b_busy;
  int unsigned            b_seq;
  bit                     aw_waiting;
  longint unsigned        aw_valid_cycle;
  bit                     ar_waiting;
  longint unsigned        ar_valid_cycle;

  initial begin
    longint unsigned value;
    words_log2 = MEM_WORDS_LOG2;
    if (!$value$plusargs("high_page_limit=%d", high_page_limit)) high_page_limit = 16384;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 1;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 320;
    if (!$value$plusargs("blat_min=%d", blat_min)) blat_min = 1;
    if (!$value$plusargs("blat_max=%d", blat_max)) blat_max = 64;
    if (!$value$plusargs("stall_pct=%d", stall_pct)) stall_pct = 10;
    if (lat_min < 1) lat_min = 1;
    if (lat_max < lat_min) lat_max = lat_min;
    if (blat_min < 1) blat_min = 1;
    if (blat_max < blat_min) blat_max = blat_min;
    if (stall_pct > 95) stall_pct = 95;
    interleave = $test$plusargs("no_interleave") == 0;
    in_order = $test$plusargs("in_order") != 0;

    err_rd_enable = 1'b0;
    err_wr_enable = 1'b0;
    if ($value$plusargs("err_rd_lo=%h", value)) begin
      err_rd_enable = 1'b1;
      err_rd_window.lo = value;
      if (!$value$plusargs("err_rd_hi=%h", value)) value = err_rd_window.lo + 1;
      err_rd_window.hi = value;
    end
    if ($value$plusargs("err_wr_lo=%h", value)) begin
      err_wr_enable = 1'b1;
      err_wr_window.lo = value;
      if (!$value$plusargs("err_wr_hi=%h", value)) value = err_wr_window.lo + 1;
      err_wr_window.hi = value;
    end
    if (!$value$plusargs("err_resp=%d", value)) value = 2;
    err_resp = value[1:0];
    if (!$value$plusargs("err_wr_resp=%d", value)) value = 64'(err_resp);
    err_wr_resp = value[1:0];
    err_hold = 1'b0;
    err_pair = 1'b0;
    if (!$value$plusargs("err_after=%d", err_after)) err_after = 1;
    if (err_after == 0) err_after = 1;
    if (!$value$plusargs("err_beat=%d", err_beat)) err_beat = -1;

    bdelay_enable = 1'b0;
    if ($value$plusargs("bdelay_lo=%h", value)) begin
      bdelay_enable = 1'b1;
      bdelay_window.lo = value;
      if (!$value$plusargs("bdelay_hi=%h", value)) value = bdelay_window.lo + 1;
      bdelay_window.hi = value;
    end
    if (!$value$plusargs("bdelay_cycles=%d", bdelay_cycles)) bdelay_cycles = 4000;
    aw_hold_enable = 1'b0;
    aw_hold_cycles = 64;

    watch_enable = 1'b0;
    cmd_ring_enable = 1'b0;
    cpl_ring_enable = 1'b0;
    verbose = $test$plusargs("mem_verbose") != 0;
    high_enable = $value$plusargs("addr_high=%h", value) != 0;
    high_bits = value[7:0];
    error_count = 0;
    first_error = "";
    cycle = 0;
    seq_next = 0;
    err_rd_matches = 0;
    err_wr_matches = 0;
    clear_counters();
    drop_outstanding();
  end

  function automatic void report(string message);
    if (error_count == 0) first_error = message;
    error_count++;
    $display("[%0t] TB ERROR mem: %s", $time, message);
  endfunction

  function automatic void clear_counters();
    ar_count = 0;
    aw_count = 0;
    ar_cmd_count = 0;
    aw_cpl_count = 0;
    aw_watch_count = 0;
    b_cpl_count = 0;
    error_events.delete();
    refused_words.delete();
    forget_command_error();
  endfunction

  function automatic void forget_command_error();
    command_error_seen = 1'b0;
    command_record_seen = 1'b0;
    writes_after_error = 0;
    reads_after_error = 0;
  endfunction

  function automatic void note_error(error_event_t event_entry);
    error_events.push_back(event_entry);
    if (command_error_seen) return;
    command_error_seen = 1'b1;
    command_error = event_entry;
  endfunction

  // Snapshots the old content of the output region before the command starts
  function automatic void watch_output(longint unsigned lo, longint unsigned bytes,
                                       check_word_t expected[$]);
    watch_enable = 1'b1;
    watch_window.lo = low_addr(lo);
    watch_window.hi = watch_window.lo + bytes;
    watch_old.delete();
    watch_new.delete();
    for (longint unsigned addr = watch_window.lo; addr < watch_window.hi; addr += 4)
      watch_old[addr] = peek(addr);
    foreach (expected[i]) watch_new[low_addr(expected[i].word * 4)] = expected[i];
  endfunction

  // A watch that saw no error or no record checked nothing, so it fails
  function automatic void end_watch();
    if (watch_enable && !command_error_seen) report("output watch ended without an error response");
    else if (watch_enable && !command_record_seen)
      report({"output watch ended without a record after ", command_error_text()});
    watch_enable = 1'b0;
  endfunction

  function automatic string command_error_text();
    string channel;
    channel = command_error.write ? "write" : "read";
    return $sformatf("the %s error at cycle %0d on 0x%010h", channel, command_error.cycle,
                     command_error.addr);
  endfunction

  // A burst first presented after the cycle of the command's first error
  // handshake was queued before the engine saw the error, and only a few may be.
  function automatic void count_after_error(string kind, burst_t burst);
    int unsigned count;
    int unsigned limit;
    if (!watch_enable || !command_error_seen || command_record_seen) return;
    if (burst.valid_cycle <= command_error.cycle) return;
    if (kind == "read") begin
      reads_after_error++;
      count = reads_after_error;
      limit = READS_AFTER_ERROR;
    end else begin
      writes_after_error++;
      count = writes_after_error;
      limit = WRITES_AFTER_ERROR;
    end
    if (count > limit)
      report($sformatf(
             "%s presented at cycle %0d is %s burst %0d after %s, at most %0d may follow it",
             burst_text(kind, burst),
             burst.valid_cycle,
             kind,
             count,
             command_error_text(),
             limit
             ));
  endfunction

  // Every write burst must have all its beats in by the time the record goes out
  function automatic void check_record_after_error(burst_t record);
    if (!watch_enable || !command_error_seen || command_record_seen) return;
    command_record_seen = 1'b1;
    $display("[%0t] mem %0d write and %0d read bursts presented after %s, record at cycle %0d",
             $time, writes_after_error, reads_after_error, command_error_text(),
             record.valid_cycle);
    foreach (aw_q[i])
    report($sformatf(
           "%s: %0d of %0d data beats sent when the record was presented at cycle %0d",
           burst_text("write", aw_q[i]),
           i == 0 ? w_q.size() : 0,
           aw_q[i].len + 1,
           record.valid_cycle
           ));
    if (aw_q.size() == 0 && w_q.size() > record.len + 1)
      report($sformatf(
             "%0d write data beats without an address when the record was presented at cycle %0d",
             w_q.size() - (record.len + 1),
             record.valid_cycle
             ));
  endfunction

  // A written output word must be the old one or the model's result
  function automatic void check_output_word(burst_t burst, longint unsigned addr, bit [31:0] word);
    check_word_t expected;
    if (!watch_enable || !watch_old.exists(addr)) return;
    if (word == watch_old[addr]) return;
    if (watch_new.exists(addr)) begin
      expected = watch_new[addr];
      if (((word ^ expected.data) & expected.mask) == 0) return;
    end else begin
      expected.data = 32'h0;
      expected.mask = 32'h0;
    end
    report($sformatf(
           "%s presented at cycle %0d: output word 0x%010h written 0x%08h, old 0x%08h, expected 0x%08h mask 0x%08h%s",
           burst_text("write", burst),
           burst.valid_cycle,
           addr,
           word,
           watch_old[addr],
           expected.data,
           expected.mask,
           command_error_seen ? {", after ", command_error_text()} : ""
           ));
  endfunction

  function automatic void drop_outstanding();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_q.delete();
    r_busy = 1'b0;
    b_busy = 1'b0;
    aw_waiting = 1'b0;
    ar_waiting = 1'b0;
  endfunction

  task automatic idle_outputs();
    s_axi_awready <= 1'b0;
    s_axi_wready <= 1'b0;
    s_axi_arready <= 1'b0;
    s_axi_bvalid <= 1'b0;
    s_axi_bid <= '0;
    s_axi_bresp <= '0;
    s_axi_rvalid <= 1'b0;
    s_axi_rid <= '0;
    s_axi_rdata <= '0;
    s_axi_rresp <= '0;
    s_axi_rlast <= 1'b0;
  endtask

  function automatic int unsigned outstanding();
    return rd_q.size() + aw_q.size() + b_q.size() + w_q.size();
  endfunction

  function automatic string outstanding_text();
    return $sformatf(
        "%0d reads, %0d write addresses, %0d write beats, %0d write responses",
        rd_q.size(),
        aw_q.size(),
        w_q.size(),
        b_q.size()
    );
  endfunction

  function automatic longint unsigned low_addr(longint unsigned byte_addr);
    if (!high_enable) return byte_addr;
    return byte_addr & 64'hFFFF_FFFF;
  endfunction

  // backdoor
  function automatic bit word_in_range(longint unsigned word);
    return word < (64'd1 << (ADDR_W - 2));
  endfunction

  function automatic bit [31:0] peek(longint unsigned byte_addr);
    longint unsigned word;
    longint unsigned page;
    word = low_addr(byte_addr) >> 2;
    if (word < LOW_WORDS) return mem[word[MEM_WORDS_LOG2-1:0]];
    if (!word_in_range(word)) return 32'h0;
    page = word / PAGE_WORDS;
    if (!high_pages.exists(page)) return 32'h0;
    return high_pages[page][word%PAGE_WORDS];
  endfunction

  function automatic void poke(longint unsigned byte_addr, bit [31:0] data);
    longint unsigned word;
    longint unsigned page;
    word = low_addr(byte_addr) >> 2;
    if (word >= (64'd1 << words_log2)) touched[word/PAGE_WORDS] = 1'b1;
    if (word < LOW_WORDS) begin
      mem[word[MEM_WORDS_LOG2-1:0]] = data;
      return;
    end
    if (!word_in_range(word)) return;
    page = word / PAGE_WORDS;
    if (!high_pages.exists(page)) begin
      // an untouched page reads zero, so a zero needs no page
      if (data == 0) return;
      if (high_pages.num() >= high_page_limit) begin
        report($sformatf("more than %0d pages above the low memory", high_page_limit));
        return;
      end
      high_pages[page] = '{default: 32'h0};
    end
    high_pages[page][word%PAGE_WORDS] = data;
  endfunction

  // $readmemh format with one word per line, at any 40-bit word address
  function automatic void load(string file);
    int fd;
    string line;
    string tokens[$];
    longint unsigned word;
    longint unsigned value;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      report($sformatf("cannot open %s", file));
      return;
    end
    word = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      split(line, tokens);
      foreach (tokens[i]) begin
        if (tokens[i].len() >= 2 && tokens[i].substr(0, 1) == "//") break;
        if (tokens[i][0] == "@") begin
          if (!parse_hex(tokens[i].substr(1, tokens[i].len() - 1), word))
            report($sformatf("%s: bad address %s", file, tokens[i]));
        end else if (parse_hex(tokens[i], value)) begin
          poke(word * 4, value[31:0]);
          word++;
        end else begin
          report($sformatf("%s: bad word %s", file, tokens[i]));
        end
      end
    end
    $fclose(fd);
  endfunction

  // Gives every queued write response in window its earliest slot
  function automatic void release_responses(window_t window);
    foreach (b_q[i]) if (burst_overlaps(b_q[i], window)) b_q[i].ready_cycle = cycle;
  endfunction

  function automatic void fill(longint unsigned byte_addr, longint unsigned words, bit [31:0] data);
    for (longint unsigned i = 0; i < words; i++) poke(byte_addr + 4 * i, data);
  endfunction

  // bursts
  function automatic longint unsigned burst_bytes(burst_t burst);
    return longint'(burst.len + 1) * BYTES;
  endfunction

  function automatic bit burst_overlaps(burst_t burst, window_t window);
    return overlaps(burst.addr, burst_bytes(burst), window);
  endfunction

  function automatic bit bursts_overlap(burst_t first, burst_t second);
    return first.addr < second.addr + burst_bytes(second) &&
        second.addr < first.addr + burst_bytes(first);
  endfunction

  function automatic string burst_text(string kind, burst_t burst);
    return $sformatf("%s id %0d addr 0x%010h len %0d", kind, burst.id, burst.addr, burst.len);
  endfunction

  function automatic bit record_pending();
    foreach (aw_q[i]) if (aw_q[i].record) return 1'b1;
    foreach (b_q[i]) if (b_q[i].record) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_shape(string kind, burst_t burst, logic [2:0] size,
                                      logic [1:0] burst_type);
    longint unsigned last;
    if (burst.len + 1 > MAX_BEATS) report({burst_text(kind, burst), ": more than 16 beats"});
    if (size != 3'($clog2(BYTES))) report($sformatf("%s: size %0d", burst_text(kind, burst), size));
    if (burst_type != 2'd1)
      report($sformatf("%s: burst type %0d", burst_text(kind, burst), burst_type));
    if (burst.addr % BYTES != 0)
      report({burst_text(kind, burst), ": not aligned to the bus width"});
    last = burst.addr + burst_bytes(burst) - 1;
    if (burst.addr / PAGE != last / PAGE) report({burst_text(kind, burst), ": crosses 4 KiB"});
    // writes past the case's words are checked against the writable windows instead
    if ((last >> 2) >= (64'd1 << words_log2) && !touched.exists((last >> 2) / PAGE_WORDS) &&
        (kind == "read" || wr_windows.size() == 0))
      report({burst_text(kind, burst), ": outside the memory"});
  endfunction

  function automatic void accept_read(burst_t burst, logic [2:0] size, logic [1:0] burst_type);
    int unsigned latency;
    if (high_enable) begin
      if (burst.addr >> 32 != 64'(high_bits))
        report({burst_text("read", burst), $sformatf(": address bits 39:32 are not 0x%02h", high_bits)});
      burst.addr = low_addr(burst.addr);
    end
    check_shape("read", burst, size, burst_type);
    foreach (aw_q[i])
    if (bursts_overlap(burst, aw_q[i]))
      report({
             burst_text("read", burst),
             " overlaps a write without response: ",
             burst_text("write", aw_q[i])
             });
    foreach (b_q[i])
    if (bursts_overlap(burst, b_q[i]))
      report({
             burst_text("read", burst),
             " overlaps a write without response: ",
             burst_text("write", b_q[i])
             });
    if (record_pending())
      report({burst_text("read", burst), " issued before the record write response"});
    if (cmd_ring_enable && burst_overlaps(burst, cmd_ring)) begin
      ar_cmd_count++;
      fetches++;
      forget_command_error();
      fetch_valid_cycle = burst.valid_cycle;
      if (burst.len + 1 != DESC_BYTES / BYTES || burst.addr % DESC_BYTES != 0)
        report({burst_text("read", burst), ": descriptor fetch must be one aligned 64-byte burst"});
      if (outstanding() != 0)
        report({burst_text("read", burst), ": descriptor fetch with ", outstanding_text()});
    end
    burst.resp = RESP_OKAY;
    burst.err_at = 0;
    if (err_rd_enable && burst_overlaps(burst, err_rd_window)) begin
      err_rd_matches++;
      if (err_rd_matches >= err_after) burst.resp = err_resp;
    end
    if (err_beat > 0) burst.err_at = err_beat > burst.len ? burst.len : err_beat;
    if (!(cmd_ring_enable && burst_overlaps(burst, cmd_ring))) count_after_error("read", burst);
    latency = $urandom_range(lat_max, lat_min);
    burst.ready_cycle = cycle + latency;
    ar_count++;
    rd_q.push_back(burst);
    if (verbose) $display("[%0t] mem %s resp %0d", $time, burst_text("read", burst), burst.resp);
  endfunction

  function automatic void accept_write(burst_t burst, logic [2:0] size, logic [1:0] burst_type);
    bit writable;
    if (high_enable) begin
      if (burst.addr >> 32 != 64'(high_bits))
        report({burst_text("write", burst), $sformatf(": address bits 39:32 are not 0x%02h", high_bits)});
      burst.addr = low_addr(burst.addr);
    end
    check_shape("write", burst, size, burst_type);
    foreach (rd_q[i])
    if (bursts_overlap(burst, rd_q[i]))
      report(
          {burst_text("write", burst), " overlaps an unfinished read: ", burst_text("read", rd_q[i])
          });
    foreach (aw_q[i])
    if (bursts_overlap(burst, aw_q[i]))
      report({
             burst_text("write", burst),
             " overlaps a write without response: ",
             burst_text("write", aw_q[i])
             });
    foreach (b_q[i])
    if (bursts_overlap(burst, b_q[i]))
      report({
             burst_text("write", burst),
             " overlaps a write without response: ",
             burst_text("write", b_q[i])
             });
    if (record_pending())
      report({burst_text("write", burst), " issued before the record write response"});
    writable = wr_windows.size() == 0;
    foreach (wr_windows[i])
    if (inside_window(burst.addr, burst_bytes(burst), wr_windows[i])) writable = 1'b1;
    if (!writable) report({burst_text("write", burst), " outside every writable window"});
    burst.record = 1'b0;
    if (cpl_ring_enable && burst_overlaps(burst, cpl_ring)) begin
      aw_cpl_count++;
      record_aw_cycle = cycle;
      // a rewrite after a fatal error carries the first attempt's value
      if (!record_fetch.exists(burst.addr) || record_fetch[burst.addr] != fetches) begin
        record_cycles[burst.addr] = burst.valid_cycle - fetch_valid_cycle;
        record_fetch[burst.addr]  = fetches;
      end
      burst.record = 1'b1;
      check_record_after_error(burst);
      if (burst.len + 1 != RECORD_BYTES / BYTES || burst.addr % RECORD_BYTES != 0)
        report({burst_text("write", burst), ": record write must be one aligned 32-byte burst"});
      // W beats may lead their address, so only bursts count here
      if (rd_q.size() + aw_q.size() + b_q.size() != 0)
        report({burst_text("write", burst), ": record written with ", outstanding_text()});
    end
    if (watch_enable && burst_overlaps(burst, watch_window)) aw_watch_count++;
    if (!burst.record) count_after_error("write", burst);
    burst.resp = RESP_OKAY;
    burst.err_at = 0;
    if (err_wr_enable && burst_overlaps(burst, err_wr_window)) begin
      err_wr_matches++;
      if (err_wr_matches >= err_after) burst.resp = err_wr_resp;
    end
    aw_count++;
    aw_q.push_back(burst);
    if (verbose) $display("[%0t] mem %s resp %0d", $time, burst_text("write", burst), burst.resp);
  endfunction

  // Pairs write data with addresses in order. Memory changes only once the
  // whole burst is in, and never for a burst answered with an error.
  function automatic void complete_writes();
    while (aw_q.size() != 0 && w_q.size() >= aw_q[0].len + 1) begin
      burst_t burst;
      int unsigned latency;
      burst = aw_q.pop_front();
      for (int unsigned beat = 0; beat <= burst.len; beat++) begin
        beat_t data_beat;
        longint unsigned base;
        data_beat = w_q.pop_front();
        if (data_beat.last != (beat == burst.len))
          report($sformatf(
                 "%s: WLAST %0d on beat %0d", burst_text("write", burst), data_beat.last, beat));
        base = burst.addr + longint'(beat) * BYTES;
        if (burst.resp != RESP_OKAY) begin
          for (int w = 0; w < WORDS; w++) refused_words[base+4*w] = data_beat.data[32*w+:32];
          continue;
        end
        for (int w = 0; w < WORDS; w++) begin
          bit [31:0] word;
          word = peek(base + 4 * w);
          for (int b = 0; b < 4; b++)
          if (data_beat.strb[4*w+b]) word[8*b+:8] = data_beat.data[32*w+8*b+:8];
          check_output_word(burst, base + 4 * w, word);
          poke(base + 4 * w, word);
        end
      end
      latency = $urandom_range(blat_max, blat_min);
      if (bdelay_enable && burst_overlaps(burst, bdelay_window)) latency += bdelay_cycles;
      burst.ready_cycle = cycle + latency;
      b_q.push_back(burst);
    end
  endfunction

  // an older burst of the same ID is queued ahead of entry index
  function automatic bit behind_same_id(ref burst_t queue[$], input int index);
    for (int j = 0; j < index; j++) if (queue[j].id == queue[index].id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [1:0] beat_resp(burst_t burst);
    if (err_beat < 0 || burst.beat == burst.err_at) return burst.resp;
    return RESP_OKAY;
  endfunction

  function automatic bit held(burst_t burst);
    return err_hold && burst.resp != RESP_OKAY && burst.beat == burst.err_at;
  endfunction

  // Oldest burst of each ID only, so beats and responses of one ID stay in order
  function automatic int pick(ref burst_t queue[$]);
    int candidates[$];
    if (in_order) begin
      if (queue.size() == 0 || queue[0].ready_cycle > cycle || held(queue[0])) return -1;
      return 0;
    end
    foreach (queue[i]) begin
      if (queue[i].ready_cycle > cycle) continue;
      if (held(queue[i])) continue;
      if (!behind_same_id(queue, i)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // oldest ready error burst of its ID that waits at its error beat, or -1
  function automatic int pick_error(ref burst_t queue[$]);
    foreach (queue[i]) begin
      if (queue[i].ready_cycle > cycle || queue[i].resp == RESP_OKAY) continue;
      if (queue[i].beat != queue[i].err_at) continue;
      if (!behind_same_id(queue, i)) return i;
    end
    return -1;
  endfunction

  function automatic int find_seq(ref burst_t queue[$], input int unsigned seq);
    foreach (queue[i]) if (queue[i].seq == seq) return i;
    return -1;
  endfunction

  function automatic void present_beat(int index);
    burst_t burst;
    longint unsigned base;
    burst = rd_q[index];
    base  = burst.addr + longint'(burst.beat) * BYTES;
    for (int w = 0; w < WORDS; w++)
    s_axi_rdata[32*w+:32] <= (beat_resp(burst) == RESP_OKAY) ? peek(base + 4 * w) : 32'hDEAD_BEEF;
    s_axi_rid <= ID_W'(burst.id);
    s_axi_rresp <= beat_resp(burst);
    s_axi_rlast <= burst.beat == burst.len;
    s_axi_rvalid <= 1'b1;
    r_busy = 1'b1;
    r_seq  = burst.seq;
  endfunction

  function automatic void present_response(int index);
    s_axi_bid <= ID_W'(b_q[index].id);
    s_axi_bresp <= b_q[index].resp;
    s_axi_bvalid <= 1'b1;
    b_busy = 1'b1;
    b_seq  = b_q[index].seq;
  endfunction

  // Gives up after aw_hold_cycles, because the master need not send data ahead of its address
  function automatic bit aw_held();
    int unsigned waiting;
    if (!overlaps(low_addr(longint'(s_axi_awaddr)), 1, aw_hold_window)) return 1'b0;
    if (cycle - aw_valid_cycle >= aw_hold_cycles) return 1'b0;
    waiting = 0;
    foreach (aw_q[i]) waiting += aw_q[i].len + 1;
    return w_q.size() < waiting + int'(s_axi_awlen) + 1;
  endfunction

  function automatic bit stall();
    return $urandom_range(99) < stall_pct;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      drop_outstanding();
      idle_outputs();
    end else begin
      int index;

      // address channels
      if (s_axi_arvalid && !ar_waiting) begin
        ar_waiting = 1'b1;
        ar_valid_cycle = cycle;
      end
      if (s_axi_awvalid && !aw_waiting) begin
        aw_waiting = 1'b1;
        aw_valid_cycle = cycle;
      end
      if (s_axi_arvalid && s_axi_arready) begin
        burst_t burst;
        burst.seq = seq_next++;
        burst.id = int'(s_axi_arid);
        burst.addr = longint'(s_axi_araddr);
        burst.len = int'(s_axi_arlen);
        burst.beat = 0;
        burst.valid_cycle = ar_valid_cycle;
        burst.record = 1'b0;
        ar_waiting = 1'b0;
        last_handshake_cycle = cycle;
        accept_read(burst, s_axi_arsize, s_axi_arburst);
      end
      if (s_axi_awvalid && s_axi_awready) begin
        burst_t burst;
        burst.seq = seq_next++;
        burst.id = int'(s_axi_awid);
        burst.addr = longint'(s_axi_awaddr);
        burst.len = int'(s_axi_awlen);
        burst.beat = 0;
        burst.valid_cycle = aw_valid_cycle;
        aw_waiting = 1'b0;
        last_handshake_cycle = cycle;
        accept_write(burst, s_axi_awsize, s_axi_awburst);
      end

      // read data, ahead of write responses so that a read error is
      // logged first when both land in one cycle
      if (s_axi_rvalid && s_axi_rready) begin
        index = find_seq(rd_q, r_seq);
        if (index >= 0) begin
          if (rd_q[index].resp != RESP_OKAY && rd_q[index].beat == rd_q[index].err_at) begin
            error_event_t event_entry;
            event_entry.write = 1'b0;
            event_entry.addr  = rd_q[index].addr;
            event_entry.beat  = rd_q[index].beat;
            event_entry.cycle = cycle;
            note_error(event_entry);
          end
          rd_q[index].beat++;
          if (rd_q[index].beat > rd_q[index].len) rd_q.delete(index);
        end
        r_busy = 1'b0;
        s_axi_rvalid <= 1'b0;
      end
      if (err_pair && !r_busy && !b_busy) begin
        int read_index;
        int write_index;
        read_index  = pick_error(rd_q);
        write_index = pick_error(b_q);
        if (read_index >= 0 && write_index >= 0) begin
          present_beat(read_index);
          present_response(write_index);
          err_pair = 1'b0;
          err_hold = 1'b0;
        end
      end
      if (!r_busy && !stall()) begin
        index = -1;
        if (!interleave) index = find_seq(rd_q, r_seq);
        if (index >= 0 && rd_q[index].beat == 0) index = -1;
        // a burst held at a later error beat keeps the data channel to itself
        if (index >= 0 && held(rd_q[index])) index = -2;
        if (index == -1) index = pick(rd_q);
        if (index >= 0) present_beat(index);
      end

      // write data and responses
      if (s_axi_wvalid && s_axi_wready) begin
        beat_t data_beat;
        data_beat.data = s_axi_wdata;
        data_beat.strb = s_axi_wstrb;
        data_beat.last = s_axi_wlast;
        w_q.push_back(data_beat);
      end
      complete_writes();
      if (s_axi_bvalid && s_axi_bready) begin
        index = find_seq(b_q, b_seq);
        if (index >= 0) begin
          if (b_q[index].resp != RESP_OKAY) begin
            error_event_t event_entry;
            event_entry.write = 1'b1;
            event_entry.addr  = b_q[index].addr;
            event_entry.beat  = 0;
            event_entry.cycle = cycle;
            note_error(event_entry);
          end
          if (b_q[index].record) b_cpl_count++;
          b_q.delete(index);
        end
        b_busy = 1'b0;
        s_axi_bvalid <= 1'b0;
      end
      if (!b_busy && !stall()) begin
        index = pick(b_q);
        if (index >= 0) present_response(index);
      end

      // ready stalls
      s_axi_arready <= !stall();
      if (aw_hold_enable)
        s_axi_awready <= s_axi_awvalid && !s_axi_awready && !aw_held() && !stall();
      else s_axi_awready <= !stall();
      s_axi_wready  <= !stall();
    end
  end

endmodule
