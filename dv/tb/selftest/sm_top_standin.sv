// Behavioural stand-in for sm_top, used only to exercise the bench. It keeps
// the register map, rings, records, parameter checks and AXI error handling,
// but computes nothing: the output words of a command are replayed from the
// check files of the case named by +case. It proves the bench, not the engine.
module sm_top #(
    parameter BUTTERFLIES = 16,
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter AXI_DATA_W = 256,
    parameter AXI_ADDR_W = 40,
    parameter AXI_ID_W = 5
) (
    input clk,
    input rst_n,

    input        [15:0] s_axil_awaddr,
    input               s_axil_awvalid,
    output logic        s_axil_awready,
    input        [31:0] s_axil_wdata,
    input        [ 3:0] s_axil_wstrb,
    input               s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input               s_axil_bready,
    input        [15:0] s_axil_araddr,
    input               s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input               s_axil_rready,

    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awvalid,
    input                           m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input                           m_axi_wready,
    input        [    AXI_ID_W-1:0] m_axi_bid,
    input        [             1:0] m_axi_bresp,
    input                           m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [    AXI_ID_W-1:0] m_axi_arid,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arvalid,
    input                           m_axi_arready,
    input        [    AXI_ID_W-1:0] m_axi_rid,
    input        [  AXI_DATA_W-1:0] m_axi_rdata,
    input        [             1:0] m_axi_rresp,
    input                           m_axi_rlast,
    input                           m_axi_rvalid,
    output logic                    m_axi_rready,

    output logic irq
);

  import sm_tb_pkg::*;

  localparam int BYTES = AXI_DATA_W / 8;
  localparam int WORDS = AXI_DATA_W / 32;
  localparam longint unsigned ADDR_MASK = (64'd1 << AXI_ADDR_W) - 1;

  // registers, all updated with blocking assignments
  bit                     enable;
  bit                     halted;
  bit                     fatal;
  bit                     running;
  bit                     fatal_clear;
  bit              [ 2:0] irq_status;
  bit              [ 2:0] irq_enable;
  bit              [31:0] err_info;
  longint unsigned        err_addr;
  longint unsigned        cmd_base;
  bit              [ 3:0] cmd_log2;
  int unsigned            cmd_tail;
  int unsigned            cmd_head;
  longint unsigned        cpl_base;
  bit              [ 3:0] cpl_log2;
  int unsigned            cpl_head;
  int unsigned            cpl_tail;
  longint unsigned        ws_base;
  bit              [31:0] sets                          [   8]             [4];
  bit              [31:0] primes                        [  32]             [7];
  bit              [31:0] consts                        [8192];

  // words to replay, by word address
  bit              [31:0] replay                        [longint unsigned];

  wire                    active = cmd_head != cmd_tail;

  // a size field above 12 acts as 12
  function automatic int unsigned ring_mask(bit [3:0] log2);
    return (32'd1 << (log2 > 12 ? 12 : log2)) - 1;
  endfunction

  function automatic bit [31:0] set_fields(int unsigned word);
    case (word)
      0: return 32'h800F_FF1F;
      1: return 32'h0003_FFFF;
      2: return 32'h001F_1F1F;
      default: return 32'h0000_1FFF;
    endcase
  endfunction

  function automatic bit tables_locked();
    return active && !halted;
  endfunction

  function automatic bit [31:0] read_reg(int unsigned addr, output bit refused);
    refused = 1'b0;
    if (addr >= REG_CONST) begin
      if (tables_locked()) begin
        refused = 1'b1;
        return 32'h0;
      end
      return consts[(addr-REG_CONST)/4];
    end
    if (addr >= REG_PRIME && addr < REG_PRIME + 32 * PRIME_STRIDE) begin
      if ((addr % PRIME_STRIDE) / 4 == 7) return 32'h0;
      return primes[(addr-REG_PRIME)/PRIME_STRIDE][(addr%PRIME_STRIDE)/4];
    end
    if (addr >= REG_SET && addr < REG_SET + 8 * SET_STRIDE) begin
      if ((addr % SET_STRIDE) / 4 >= 4) return 32'h0;
      return sets[(addr-REG_SET)/SET_STRIDE][(addr%SET_STRIDE)/4];
    end
    case (addr)
      REG_ID: return ID_VALUE;
      REG_BUILD:
      return 32'(BUTTERFLIES) | 32'(LOGN_MAX) << 8 | 32'(L_MAX) << 12 | 32'(AXI_DATA_W / 8) << 16;
      REG_CTRL: return 32'(enable);
      REG_STATUS: return 32'(active) | 32'(running) << 1 | 32'(halted) << 2 | 32'(fatal) << 3;
      REG_IRQ_STATUS: return 32'(irq_status);
      REG_IRQ_ENABLE: return 32'(irq_enable);
      REG_ERR_INFO: return err_info;
      REG_ERR_ADDR_LO: return err_addr[31:0];
      REG_ERR_ADDR_HI: return err_addr[63:32];
      REG_CMD_BASE_LO: return cmd_base[31:0];
      REG_CMD_BASE_HI: return cmd_base[63:32];
      REG_CMD_LOG2SIZE: return 32'(cmd_log2);
      REG_CMD_TAIL: return cmd_tail;
      REG_CMD_HEAD: return cmd_head;
      REG_CPL_BASE_LO: return cpl_base[31:0];
      REG_CPL_BASE_HI: return cpl_base[63:32];
      REG_CPL_LOG2SIZE: return 32'(cpl_log2);
      REG_CPL_HEAD: return cpl_head;
      REG_CPL_TAIL: return cpl_tail;
      REG_WS_BASE_LO: return ws_base[31:0];
      REG_WS_BASE_HI: return ws_base[63:32];
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit write_reg(int unsigned addr, bit [31:0] data);
    if (addr >= REG_CONST || (addr >= REG_PRIME && addr < REG_PRIME + 32 * PRIME_STRIDE)
        || (addr >= REG_SET && addr < REG_SET + 8 * SET_STRIDE)) begin
      if (tables_locked()) return 1'b1;
      if (addr >= REG_CONST) consts[(addr-REG_CONST)/4] = data;
      else if (addr >= REG_PRIME) begin
        if ((addr % PRIME_STRIDE) / 4 < 7)
          primes[(addr-REG_PRIME)/PRIME_STRIDE][(addr%PRIME_STRIDE)/4] = data;
      end else if ((addr % SET_STRIDE) / 4 < 4)
        sets[(addr-REG_SET)/SET_STRIDE][(addr%SET_STRIDE)/4] = data & set_fields(
            (addr % SET_STRIDE) / 4
        );
      return 1'b0;
    end
    case (addr)
      REG_CTRL: begin
        enable = data[0];
        if (data[1]) halted = 1'b0;
        if (data[2] && fatal) fatal_clear = 1'b1;
      end
      REG_IRQ_STATUS: irq_status &= ~data[2:0];
      REG_IRQ_ENABLE: irq_enable = data[2:0];
      REG_CMD_BASE_LO: cmd_base[31:0] = data;
      REG_CMD_BASE_HI: cmd_base[63:32] = data & 32'(ADDR_MASK >> 32);
      REG_CMD_LOG2SIZE: cmd_log2 = data[3:0];
      REG_CMD_TAIL: cmd_tail = data & ring_mask(cmd_log2);
      REG_CPL_BASE_LO: cpl_base[31:0] = data;
      REG_CPL_BASE_HI: cpl_base[63:32] = data & 32'(ADDR_MASK >> 32);
      REG_CPL_LOG2SIZE: cpl_log2 = data[3:0];
      REG_CPL_HEAD: cpl_head = data & ring_mask(cpl_log2);
      REG_WS_BASE_LO: ws_base[31:0] = data;
      REG_WS_BASE_HI: ws_base[63:32] = data & 32'(ADDR_MASK >> 32);
      default: ;
    endcase
    return 1'b0;
  endfunction

  task automatic reset_registers();
    enable = 1'b0;
    halted = 1'b0;
    fatal = 1'b0;
    running = 1'b0;
    fatal_clear = 1'b0;
    irq_status = '0;
    irq_enable = '0;
    err_info = '0;
    err_addr = 0;
    cmd_base = 0;
    cmd_log2 = 0;
    cmd_tail = 0;
    cmd_head = 0;
    cpl_base = 0;
    cpl_log2 = 0;
    cpl_head = 0;
    cpl_tail = 0;
    ws_base = 0;
    foreach (sets[s, w]) sets[s][w] = 32'h0;
  endtask

  // AXI4-Lite slave, one access of each kind at a time
  bit        have_addr;
  bit        have_data;
  bit [15:0] write_addr;
  bit [31:0] write_data;
  bit        read_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      have_addr = 1'b0;
      have_data = 1'b0;
      read_busy = 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_bvalid  <= 1'b0;
      s_axil_bresp   <= 2'd0;
      s_axil_arready <= 1'b0;
      s_axil_rvalid  <= 1'b0;
      s_axil_rdata   <= 32'h0;
      s_axil_rresp   <= 2'd0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        have_addr  = 1'b1;
        write_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        have_data  = 1'b1;
        write_data = s_axil_wdata;
      end
      if (s_axil_bvalid && s_axil_bready) s_axil_bvalid <= 1'b0;
      if (have_addr && have_data && !s_axil_bvalid) begin
        s_axil_bresp  <= write_reg(write_addr & 16'hFFFC, write_data) ? RESP_SLVERR : RESP_OKAY;
        s_axil_bvalid <= 1'b1;
        have_addr = 1'b0;
        have_data = 1'b0;
      end
      s_axil_awready <= !have_addr;
      s_axil_wready  <= !have_data;
      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
        read_busy = 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        bit refused;
        s_axil_rdata  <= read_reg(s_axil_araddr & 16'hFFFC, refused);
        s_axil_rresp  <= refused ? RESP_SLVERR : RESP_OKAY;
        s_axil_rvalid <= 1'b1;
        read_busy = 1'b1;
      end
      s_axil_arready <= !read_busy;
    end
  end

  always @(posedge clk) irq <= rst_n && (irq_status & irq_enable) != 0;

  // AXI4 master, one burst at a time
  bit                     aborted;
  bit                     error_seen;
  bit              [31:0] error_info;
  longint unsigned        error_addr;
  longint unsigned        cycle;
  bit              [31:0] burst_words[$];

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    m_axi_awvalid = 1'b0;
    m_axi_wvalid = 1'b0;
    m_axi_arvalid = 1'b0;
    m_axi_bready = 1'b0;
    m_axi_rready = 1'b0;
    m_axi_awsize = 3'($clog2(BYTES));
    m_axi_arsize = 3'($clog2(BYTES));
    m_axi_awburst = 2'd1;
    m_axi_arburst = 2'd1;
    m_axi_wstrb = '1;
    m_axi_awid = '0;
    m_axi_arid = '0;
  end

  function automatic void note_error(bit write, bit [1:0] resp, longint unsigned addr);
    if (!error_seen) begin
      error_seen = 1'b1;
      error_info = 32'h100 | 32'(write) << 4 | 32'(resp);
      error_addr = addr;
    end
  endfunction

  task automatic read_burst(longint unsigned addr, int unsigned beats);
    burst_words.delete();
    m_axi_araddr  <= AXI_ADDR_W'(addr);
    m_axi_arlen   <= 8'(beats - 1);
    m_axi_arvalid <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        m_axi_arvalid <= 1'b0;
        return;
      end
      if (m_axi_arready) break;
    end
    m_axi_arvalid <= 1'b0;
    m_axi_rready  <= 1'b1;
    for (int unsigned beat = 0; beat < beats;) begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        m_axi_rready <= 1'b0;
        return;
      end
      if (m_axi_rvalid) begin
        if (m_axi_rresp != RESP_OKAY) note_error(1'b0, m_axi_rresp, addr);
        for (int w = 0; w < WORDS; w++) burst_words.push_back(m_axi_rdata[32*w+:32]);
        beat++;
      end
    end
    m_axi_rready <= 1'b0;
  endtask

  task automatic write_burst(longint unsigned addr, int unsigned beats, bit replayed);
    m_axi_awaddr  <= AXI_ADDR_W'(addr);
    m_axi_awlen   <= 8'(beats - 1);
    m_axi_awvalid <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        m_axi_awvalid <= 1'b0;
        return;
      end
      if (m_axi_awready) break;
    end
    m_axi_awvalid <= 1'b0;
    m_axi_wvalid  <= 1'b1;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      logic [AXI_DATA_W-1:0] data;
      // one assignment per beat: partial non-blocking writes from a
      // suspending process are not safe in Verilator
      for (int w = 0; w < WORDS; w++) begin
        longint unsigned word;
        int index;
        word  = (addr >> 2) + beat * WORDS + w;
        index = beat * WORDS + w;
        if (!replayed) data[32*w+:32] = index < burst_words.size() ? burst_words[index] : 32'h0;
        else data[32*w+:32] = replay.exists(word) ? replay[word] : 32'h0;
      end
      m_axi_wdata <= data;
      m_axi_wlast <= beat == beats - 1;
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          aborted = 1'b1;
          m_axi_wvalid <= 1'b0;
          return;
        end
        if (m_axi_wready) break;
      end
    end
    m_axi_wvalid <= 1'b0;
    m_axi_bready <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        m_axi_bready <= 1'b0;
        return;
      end
      if (m_axi_bvalid) break;
    end
    if (m_axi_bresp != RESP_OKAY) note_error(1'b1, m_axi_bresp, addr);
    m_axi_bready <= 1'b0;
    @(posedge clk);
  endtask

  // bursts of at most 16 beats that stay inside 4 KiB pages
  task automatic move(bit write, longint unsigned addr, longint unsigned bytes, bit replayed);
    while (bytes != 0 && !aborted && !error_seen) begin
      longint unsigned chunk;
      chunk = 4096 - addr % 4096;
      if (chunk > 16 * BYTES) chunk = 16 * BYTES;
      if (chunk > bytes) chunk = bytes;
      if (write) write_burst(addr, int'(chunk / BYTES), replayed);
      else read_burst(addr, int'(chunk / BYTES));
      addr += chunk;
      bytes -= chunk;
    end
  endtask

  function automatic int unsigned check_command(bit [31:0] op, longint unsigned addrs[4]);
    bit [31:0] cfg;
    bit [31:0] bases;
    int unsigned logn;
    int unsigned l;
    int unsigned k;
    int unsigned dnum;
    int unsigned alpha;
    cfg = sets[op[10:8]][0];
    bases = sets[op[10:8]][2];
    logn = cfg[4:0];
    l = cfg[11:8];
    k = cfg[15:12];
    dnum = cfg[19:16];
    if (op[7:0] != OP_MUL && op[7:0] != OP_MUL_RELIN) return RECORD_BAD_PARAM;
    if (!cfg[31] || logn < 12 || logn > LOGN_MAX || l < 1 || l > L_MAX || dnum < 1 || dnum > l)
      return RECORD_BAD_PARAM;
    if (k < 1 || k > L_MAX + 2) return RECORD_BAD_PARAM;
    if (sets[op[10:8]][1] < 2 || sets[op[10:8]][1] > (1 << 17) + 1) return RECORD_BAD_PARAM;
    alpha = (l + dnum - 1) / dnum;
    if (bases[4:0] + l > 32 || bases[12:8] + k > 32 || bases[20:16] + alpha > 32)
      return RECORD_BAD_PARAM;
    if (sets[op[10:8]][3][12:0] + 4 + dnum > 8192) return RECORD_BAD_PARAM;
    for (int i = 0; i < 4; i++) begin
      if (i == 2 && op[7:0] == OP_MUL) continue;
      if (addrs[i] % 4096 != 0) return RECORD_BAD_PARAM;
    end
    return RECORD_DONE;
  endfunction

  task automatic run_command();
    longint unsigned desc_addr;
    longint unsigned addrs[4];
    longint unsigned start;
    longint unsigned record_addr;
    bit [31:0] op;
    bit [31:0] tag;
    bit [31:0] record[8];
    bit [31:0] cfg;
    int unsigned status;
    int unsigned limb_bytes;
    running = 1'b1;
    error_seen = 1'b0;
    start = cycle;
    desc_addr = cmd_base + 64 * longint'(cmd_head);
    move(1'b0, desc_addr, 64, 1'b0);
    if (aborted) return;
    op  = 0;
    tag = 0;
    if (!error_seen) begin
      op  = burst_words[0];
      tag = burst_words[1];
      for (int i = 0; i < 4; i++)
      addrs[i] = {32'(burst_words[3+2*i]), 32'(burst_words[2+2*i])} & ADDR_MASK;
      status = check_command(op, addrs);
    end else begin
      status = RECORD_AXI_ERROR;
    end
    cfg = sets[op[10:8]][0];
    limb_bytes = 4 << cfg[4:0];
    if (status == RECORD_DONE) begin
      // a little input and workspace traffic, then the replayed result
      move(1'b0, addrs[0], limb_bytes, 1'b0);
      move(1'b0, addrs[1], limb_bytes, 1'b0);
      if (op[7:0] == OP_MUL_RELIN) move(1'b0, addrs[2], limb_bytes, 1'b0);
      move(1'b1, ws_base, limb_bytes, 1'b0);
      move(1'b0, ws_base, limb_bytes, 1'b0);
      move(1'b1, addrs[3], longint'(op[7:0] == OP_MUL ? 3 : 2) * cfg[11:8] * limb_bytes, 1'b1);
      if (aborted) return;
      if (error_seen) status = RECORD_AXI_ERROR;
    end
    record = '{default: 32'h0};
    record[0] = tag;
    record[1] = cmd_head | 32'(status) << 16;
    if (error_seen) begin
      record[3] = error_addr[31:0];
      record[4] = error_addr[63:32];
      record[5] = error_info;
      err_info  = error_info;
      err_addr  = error_addr;
    end

    // room in the completion ring, then the record
    forever begin
      if (!rst_n) return;
      if (((cpl_tail + 1) & ring_mask(cpl_log2)) != cpl_head) break;
      @(posedge clk);
    end
    record[2] = 32'(cycle - start);
    forever begin
      record_addr = cpl_base + 32 * longint'(cpl_tail);
      burst_words.delete();
      foreach (record[w]) burst_words.push_back(record[w]);
      error_seen = 1'b0;
      move(1'b1, record_addr, 32, 1'b0);
      if (aborted) return;
      if (!error_seen) break;
      err_info = error_info;
      err_addr = error_addr;
      fatal = 1'b1;
      running = 1'b0;
      irq_status[2] = 1'b1;
      fatal_clear = 1'b0;
      forever begin
        @(posedge clk);
        if (!rst_n) return;
        if (fatal_clear) break;
      end
      fatal = 1'b0;
      fatal_clear = 1'b0;
      running = 1'b1;
    end
    cpl_tail = (cpl_tail + 1) & ring_mask(cpl_log2);
    cmd_head = (cmd_head + 1) & ring_mask(cmd_log2);
    irq_status[0] = 1'b1;
    if (status != RECORD_DONE) begin
      halted = 1'b1;
      irq_status[1] = 1'b1;
    end
    running = 1'b0;
  endtask

  // replay table from every check file of the case
  initial begin
    string dir;
    string line;
    string tokens[$];
    check_word_t words[$];
    int fd;
    if ($value$plusargs("case=%s", dir)) begin
      fd = $fopen({dir, "/ops.txt"}, "r");
      while (fd != 0 && $fgets(
          line, fd
      ) != 0) begin
        split(line, tokens);
        if (tokens.size() == 2 && tokens[0] == "check") begin
          if (read_check_file({dir, "/", tokens[1]}, words) == "")
            foreach (words[i])
            if (words[i].mask == 32'hFFFF_FFFF) replay[words[i].word] = words[i].data;
        end
      end
      if (fd != 0) $fclose(fd);
    end
  end

  initial begin
    reset_registers();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        reset_registers();
        m_axi_awvalid <= 1'b0;
        m_axi_wvalid  <= 1'b0;
        m_axi_arvalid <= 1'b0;
        m_axi_bready  <= 1'b0;
        m_axi_rready  <= 1'b0;
        aborted = 1'b0;
      end else if (enable && !halted && !fatal && cmd_head != cmd_tail) begin
        run_command();
        if (aborted) begin
          reset_registers();
          aborted = 1'b0;
        end
      end
    end
  end

endmodule
