// Unit testbench for sm_cmd.

module tb_cmd;

  parameter BUTTERFLIES = 16;
  parameter LOGN_MAX = 14;
  parameter L_MAX = 8;
  parameter AXI_DATA_W = 256;
  parameter AXI_ADDR_W = 40;
  parameter logic [31:0] ID_VALUE = 32'h534D_0100;
  localparam AW = AXI_ADDR_W;

  localparam MAX_COMMANDS = 128;
  localparam CMD_WORDS = 7;
  localparam NSETWORDS = 64;
  localparam NPRIMEWORDS = 256;
  localparam MAX_CONSTS = 256;

  // register offsets
  localparam [15:0] R_ID = 16'h0000;
  localparam [15:0] R_CTRL = 16'h0008;
  localparam [15:0] R_STATUS = 16'h000C;
  localparam [15:0] R_IRQ_STATUS = 16'h0010;
  localparam [15:0] R_IRQ_ENABLE = 16'h0014;
  localparam [15:0] R_ERR_INFO = 16'h0018;
  localparam [15:0] R_ERR_ADDR_LO = 16'h0020;
  localparam [15:0] R_ERR_ADDR_HI = 16'h0024;
  localparam [15:0] R_CMD_BASE_LO = 16'h0040;
  localparam [15:0] R_CMD_BASE_HI = 16'h0044;
  localparam [15:0] R_CMD_LOG2SIZE = 16'h0048;
  localparam [15:0] R_CMD_TAIL = 16'h004C;
  localparam [15:0] R_CMD_HEAD = 16'h0050;
  localparam [15:0] R_CPL_BASE_LO = 16'h0060;
  localparam [15:0] R_CPL_BASE_HI = 16'h0064;
  localparam [15:0] R_CPL_LOG2SIZE = 16'h0068;
  localparam [15:0] R_CPL_HEAD = 16'h006C;
  localparam [15:0] R_CPL_TAIL = 16'h0070;
  localparam [15:0] R_WS_BASE_LO = 16'h0080;
  localparam [15:0] R_WS_BASE_HI = 16'h0084;
  localparam [15:0] R_SET = 16'h0100;
  localparam [15:0] R_PRIME = 16'h0400;
  localparam [15:0] R_CONST = 16'h8000;

  localparam [31:0] ST_ACTIVE = 32'h1;
  localparam [31:0] ST_RUNNING = 32'h2;
  localparam [31:0] ST_HALTED = 32'h4;
  localparam [31:0] ST_FATAL = 32'h8;
  localparam [2:0] IRQ_RECORD = 3'b001;
  localparam [2:0] IRQ_HALT = 3'b010;
  localparam [2:0] IRQ_FATAL = 3'b100;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  localparam PHASE_MAIN = 0;
  localparam PHASE_VICTIM = 1;
  localparam PHASE_AFTER_RESET = 2;
  localparam PHASE_RESIZE = 3;
  localparam FLAG_PROBE_LOCKED = 1;
  localparam FLAG_DISABLE = 2;
  localparam FLAG_STRAY_CTRL = 4;
  localparam FLAG_SAME_CYCLE = 8;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  logic [  15:0] s_axil_awaddr = '0;
  logic          s_axil_awvalid = 1'b0;
  logic          s_axil_awready;
  logic [  31:0] s_axil_wdata = '0;
  logic [   3:0] s_axil_wstrb = 4'hF;
  logic          s_axil_wvalid = 1'b0;
  logic          s_axil_wready;
  logic [   1:0] s_axil_bresp;
  logic          s_axil_bvalid;
  logic          s_axil_bready = 1'b0;
  logic [  15:0] s_axil_araddr = '0;
  logic          s_axil_arvalid = 1'b0;
  logic          s_axil_arready;
  logic [  31:0] s_axil_rdata;
  logic [   1:0] s_axil_rresp;
  logic          s_axil_rvalid;
  logic          s_axil_rready = 1'b0;
  logic          irq;

  logic          d_rd_valid;
  logic          d_rd_ready;
  logic [AW-1:0] d_rd_addr;
  logic          d_rdata_valid;
  logic [ 255:0] d_rdata;
  logic          d_rd_done;
  logic          d_rd_err;
  logic          d_wr_valid;
  logic          d_wr_ready;
  logic [AW-1:0] d_wr_addr;
  logic [ 255:0] d_wr_data;
  logic          d_wr_done;
  logic          d_wr_err;
  logic          dma_err_clear;
  logic          dma_err_valid;
  logic [AW-1:0] dma_err_addr;
  logic [   1:0] dma_err_resp;
  logic          dma_err_write;

  logic          cmd_valid;
  logic          cmd_ready;
  logic [   7:0] cmd_opcode;
  logic [   2:0] cmd_set;
  logic [AW-1:0] cmd_addr_a;
  logic [AW-1:0] cmd_addr_b;
  logic [AW-1:0] cmd_addr_key;
  logic [AW-1:0] cmd_addr_out;
  logic [  31:0] cmd_galois;
  logic          cpl_valid;
  logic          cpl_ready;
  logic [   1:0] cpl_status;

  logic [   2:0] set_sel;
  logic [  31:0] set_cfg;
  logic [  31:0] set_t;
  logic [  31:0] set_bases;
  logic [  31:0] set_consts;
  logic [AW-1:0] ws_base;
  logic [   4:0] tbla_entry;
  logic [  31:0] tbla_p;
  logic [  31:0] tbla_mu;
  logic [  31:0] tbla_psi;
  logic [  31:0] tbla_psi_inv;
  logic [  31:0] tbla_n_inv;
  logic [  31:0] tbla_p_inv;
  logic [  31:0] tbla_half_p;
  logic [   4:0] tblb_entry;
  logic [  31:0] tblb_p;
  logic [  31:0] tblb_mu;
  logic [  31:0] tblb_half_p;
  logic          crd_valid;
  logic [  12:0] crd_addr;
  logic [  31:0] crd_data;

  sm_cmd #(
      .BUTTERFLIES(BUTTERFLIES),
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .AXI_DATA_W (AXI_DATA_W),
      .AXI_ADDR_W (AXI_ADDR_W),
      .ID_VALUE   (ID_VALUE)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .irq           (irq),
    .d_rd_valid    (d_rd_valid),
    .d_rd_ready    (d_rd_ready),
    .d_rd_addr     (d_rd_addr),
    .d_rdata_valid (d_rdata_valid),
    .d_rdata       (d_rdata),
    .d_rd_done     (d_rd_done),
    .d_rd_err      (d_rd_err),
    .d_wr_valid    (d_wr_valid),
    .d_wr_ready    (d_wr_ready),
    .d_wr_addr     (d_wr_addr),
    .d_wr_data     (d_wr_data),
    .d_wr_done     (d_wr_done),
    .d_wr_err      (d_wr_err),
    .dma_err_clear (dma_err_clear),
    .dma_err_valid (dma_err_valid),
    .dma_err_addr  (dma_err_addr),
    .dma_err_resp  (dma_err_resp),
    .dma_err_write (dma_err_write),
    .cmd_valid     (cmd_valid),
    .cmd_ready     (cmd_ready),
    .cmd_opcode    (cmd_opcode),
    .cmd_set       (cmd_set),
    .cmd_addr_a    (cmd_addr_a),
    .cmd_addr_b    (cmd_addr_b),
    .cmd_addr_key  (cmd_addr_key),
    .cmd_addr_out  (cmd_addr_out),
    .cmd_galois    (cmd_galois),
    .cpl_valid     (cpl_valid),
    .cpl_ready     (cpl_ready),
    .cpl_status    (cpl_status),
    .set_sel       (set_sel),
    .set_cfg       (set_cfg),
    .set_t         (set_t),
    .set_bases     (set_bases),
    .set_consts    (set_consts),
    .ws_base       (ws_base),
    .tbla_entry    (tbla_entry),
    .tbla_p        (tbla_p),
    .tbla_mu       (tbla_mu),
    .tbla_psi      (tbla_psi),
    .tbla_psi_inv  (tbla_psi_inv),
    .tbla_n_inv    (tbla_n_inv),
    .tbla_p_inv    (tbla_p_inv),
    .tbla_half_p   (tbla_half_p),
    .tblb_entry    (tblb_entry),
    .tblb_p        (tblb_p),
    .tblb_mu       (tblb_mu),
    .tblb_half_p   (tblb_half_p),
    .crd_valid     (crd_valid),
    .crd_addr      (crd_addr),
    .crd_data      (crd_data)
  );

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(string what, logic [255:0] got, logic [255:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s got %0h expected %0h", cycle, what, got, expected);
    end
  endfunction

  function automatic void check_true(string what, bit condition);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s", cycle, what);
    end
  endfunction

  // vectors
  logic [87:0] regs_vec[0:31];
  logic [15:0] unmapped_vec[0:31];
  logic [63:0] sets_vec[0:NSETWORDS-1];
  logic [63:0] primes_vec[0:NPRIMEWORDS-1];
  logic [47:0] consts_vec[0:MAX_CONSTS-1];
  logic [255:0] config_vec[0:0];
  logic [255:0] cmd_vec[0:CMD_WORDS*MAX_COMMANDS-1];
  logic [31:0] count_vec[0:2];
  int nregs;
  int nunmapped;
  int nconsts;
  int ncommands;
  int nmain;
  int first_resize;

  logic [63:0] cmd_base;
  logic [63:0] cpl_base;
  logic [63:0] ws_base_cfg;
  int cmd_log2;
  int cpl_log2;
  int resize_log2;
  int cmd_size;
  logic [31:0] const_image[0:8191];
  bit const_known[0:8191];

  function automatic logic [AW-1:0] aw_bits(logic [255:0] value);
    return value[AW-1:0];
  endfunction

  function automatic logic [AW-6:0] word_index(logic [63:0] addr);
    return addr[AW-1:5];
  endfunction

  // reset value of ID in the register vectors
  function automatic logic [31:0] expected_id();
    for (int r = 0; r < nregs; r++) begin
      if (regs_vec[r][87:72] == R_ID) return regs_vec[r][71:40];
    end
    return 32'hx;
  endfunction

  function automatic logic [255:0] vec_word(int index, int word);
    return cmd_vec[CMD_WORDS*index+word];
  endfunction

  function automatic logic [255:0] desc0(int i);
    return vec_word(i, 0);
  endfunction
  function automatic logic [255:0] desc1(int i);
    return vec_word(i, 1);
  endfunction
  function automatic logic [255:0] exp_record(int i);
    return vec_word(i, 2);
  endfunction
  function automatic logic [255:0] exp_cmd(int i);
    return vec_word(i, 3);
  endfunction
  function automatic logic [31:0] exp_galois(int i);
    return vec_word(i, 6)[31:0];
  endfunction
  function automatic logic [7:0] v_opcode(int i);
    return cmd_vec[CMD_WORDS*i+4][7:0];
  endfunction
  function automatic logic [2:0] v_set(int i);
    return cmd_vec[CMD_WORDS*i+4][10:8];
  endfunction
  function automatic logic [1:0] v_status(int i);
    return cmd_vec[CMD_WORDS*i+4][17:16];
  endfunction
  function automatic logic [1:0] v_err_resp(int i);
    return cmd_vec[CMD_WORDS*i+4][25:24];
  endfunction
  function automatic logic v_err_write(int i);
    return cmd_vec[CMD_WORDS*i+4][32];
  endfunction
  function automatic logic v_desc_err(int i);
    return cmd_vec[CMD_WORDS*i+4][40];
  endfunction
  function automatic logic v_rec_err(int i);
    return cmd_vec[CMD_WORDS*i+4][55:48] != 8'd0;
  endfunction
  // failed attempts of the record write
  function automatic int v_rec_fails(int i);
    return int'(cmd_vec[CMD_WORDS*i+4][55:48]);
  endfunction
  function automatic int v_phase(int i);
    return int'(cmd_vec[CMD_WORDS*i+4][63:56]);
  endfunction
  function automatic int v_delay(int i);
    return int'(cmd_vec[CMD_WORDS*i+4][79:64]);
  endfunction
  function automatic int v_flags(int i);
    return int'(cmd_vec[CMD_WORDS*i+4][95:80]);
  endfunction
  function automatic logic [63:0] v_err_addr(int i);
    return cmd_vec[CMD_WORDS*i+4][159:96];
  endfunction
  function automatic logic [1:0] v_rec_err_resp(int i);
    return cmd_vec[CMD_WORDS*i+4][161:160];
  endfunction
  function automatic logic [31:0] v_fatal_info(int i);
    return cmd_vec[CMD_WORDS*i+4][223:192];
  endfunction
  function automatic int v_slot(int i);
    return int'(cmd_vec[CMD_WORDS*i+4][239:224]);
  endfunction
  function automatic int v_cpl_slot(int i);
    return int'(cmd_vec[CMD_WORDS*i+4][255:240]);
  endfunction
  function automatic logic [63:0] v_desc_addr(int i);
    return cmd_vec[CMD_WORDS*i+5][63:0];
  endfunction
  function automatic logic [63:0] v_rec_addr(int i);
    return cmd_vec[CMD_WORDS*i+5][127:64];
  endfunction

  // ERR_INFO and ERR_ADDR once command i has its record: the record's error
  // fields, or the failed record write of a command without an earlier error
  function automatic logic [31:0] exp_err_info(int i);
    logic [255:0] record;
    record = exp_record(i);
    if (v_status(i) == 2'd1) return record[191:160];
    return v_rec_err(i) ? v_fatal_info(i) : 32'd0;
  endfunction
  function automatic logic [63:0] exp_err_addr(int i);
    logic [255:0] record;
    record = exp_record(i);
    if (v_status(i) == 2'd1) return record[159:96];
    return v_rec_err(i) ? 64'(aw_bits(v_rec_addr(i))) : 64'd0;
  endfunction

  // AXI4-Lite master
  // Half of the word-aligned offsets go out with random low address bits,
  // which the slave must ignore.
  function automatic logic [15:0] byte_offset(logic [15:0] addr);
    if (addr[1:0] == 2'b00 && $urandom_range(0, 1) == 1) return addr | 16'($urandom_range(1, 3));
    return addr;
  endfunction

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    int aw_wait;
    int w_wait;
    bit aw_done;
    bit w_done;
    int b_wait;
    logic [15:0] offset;
    offset  = byte_offset(addr);
    aw_wait = $urandom_range(0, 2);
    w_wait  = $urandom_range(0, 2);
    aw_done = 0;
    w_done  = 0;
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      s_axil_awaddr  = offset;
      s_axil_wdata   = data;
      s_axil_wstrb   = 4'($urandom);
      s_axil_awvalid = !aw_done && aw_wait == 0;
      s_axil_wvalid  = !w_done && w_wait == 0;
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1;
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    b_wait = $urandom_range(0, 3);
    forever begin
      s_axil_bready = b_wait == 0;
      if (b_wait > 0) b_wait--;
      @(posedge clk);
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int ar_wait;
    int r_wait;
    logic [15:0] offset;
    offset  = byte_offset(addr);
    ar_wait = $urandom_range(0, 2);
    forever begin
      @(negedge clk);
      s_axil_araddr  = offset;
      s_axil_arvalid = ar_wait == 0;
      if (ar_wait > 0) ar_wait--;
      @(posedge clk);
      if (s_axil_arvalid && s_axil_arready) break;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    r_wait = $urandom_range(0, 3);
    forever begin
      s_axil_rready = r_wait == 0;
      if (r_wait > 0) r_wait--;
      @(posedge clk);
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    check($sformatf("write %04h response", addr), resp, OKAY);
  endtask

  task automatic write_refused(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    check($sformatf("refused write %04h response", addr), resp, SLVERR);
  endtask

  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    check($sformatf("read %04h response", addr), resp, OKAY);
    check($sformatf("read %04h data", addr), data, expected);
  endtask

  task automatic read_value(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check($sformatf("read %04h response", addr), resp, OKAY);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // order of a read's AR handshake against a write's AW/W and B handshakes
  localparam ORDER_BEFORE = 0;
  localparam ORDER_WITH_WRITE = 1;
  localparam ORDER_BETWEEN = 2;
  localparam ORDER_WITH_RESPONSE = 3;
  localparam ORDER_AFTER = 4;

  function automatic string order_name(int order);
    case (order)
      ORDER_BEFORE: return "before AW and W";
      ORDER_WITH_WRITE: return "with AW and W";
      ORDER_BETWEEN: return "between AW/W and B";
      ORDER_WITH_RESPONSE: return "with B";
      default: return "after B";
    endcase
  endfunction

  // A write and a read, each valid and BREADY rising at its own cycle
  // counted from the first. Returns the read data, the order of the
  // handshakes as seen at the ports and the cycles from B to AR.
  task automatic write_read_timed(input logic [15:0] waddr, input logic [31:0] wdata,
                                  input logic [15:0] raddr, input int aw_at, input int w_at,
                                  input int ar_at, input int b_at, output logic [31:0] rdata,
                                  output int order, output int b_to_ar);
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit b_done;
    bit r_done;
    int aw_step;
    int w_step;
    int ar_step;
    int b_step;
    int write_step;
    logic [1:0] bresp;
    logic [1:0] rresp;
    aw_done = 0;
    w_done  = 0;
    ar_done = 0;
    b_done  = 0;
    r_done  = 0;
    for (int step = 0; !(b_done && r_done); step++) begin
      if (step > 1000) begin
        check_true($sformatf("write %04h and read %04h finished", waddr, raddr), 0);
        break;
      end
      @(negedge clk);
      s_axil_awaddr  = waddr;
      s_axil_wdata   = wdata;
      s_axil_araddr  = raddr;
      s_axil_awvalid = !aw_done && step >= aw_at;
      s_axil_wvalid  = !w_done && step >= w_at;
      s_axil_arvalid = !ar_done && step >= ar_at;
      s_axil_bready  = !b_done && step >= b_at;
      s_axil_rready  = !r_done;
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        aw_step = step;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        w_step = step;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_done = 1;
        ar_step = step;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        b_done = 1;
        b_step = step;
        bresp  = s_axil_bresp;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        r_done = 1;
        rdata  = s_axil_rdata;
        rresp  = s_axil_rresp;
      end
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_rready  = 1'b0;
    check($sformatf("timed write %04h response", waddr), bresp, OKAY);
    check($sformatf("timed read %04h response", raddr), rresp, OKAY);

    write_step = aw_step > w_step ? aw_step : w_step;
    if (ar_step < write_step) order = ORDER_BEFORE;
    else if (ar_step == write_step) order = ORDER_WITH_WRITE;
    else if (ar_step < b_step) order = ORDER_BETWEEN;
    else if (ar_step == b_step) order = ORDER_WITH_RESPONSE;
    else order = ORDER_AFTER;
    b_to_ar = ar_step - b_step;
  endtask

  // memory holding descriptors and records, 32-byte words
  logic   [ 255:0] memory                                                [logic [AW-6:0]];

  // sm_dma and sm_seq models, and the ring state as the host sees it
  int              posted = 0;  // commands handed to the ring
  int              halts_handled = 0;
  int              fatals_handled = 0;
  int              probes_done = 0;
  int              disables_done = 0;
  int              probed_index = -1;
  int              disabled_index = -1;
  int              strays_done = 0;
  int              stray_index = -1;
  int              same_cycles_done = 0;
  int              same_index = -1;
  int              resumes_disabled = 0;
  int              refatals = 0;
  int              late_fatals = 0;
  int              clears_disabled = 0;

  int              cur = 0;  // command the engine works on
  int              attempt = 0;  // record write attempts of that command
  int              records = 0;
  int              fetches = 0;
  bit              enable_shadow = 0;
  bit              halt_expect = 0;
  bit              fatal_expect = 0;
  logic   [   2:0] irq_shadow = '0;
  logic   [   2:0] irq_enable_shadow = '0;
  int              cpl_size_shadow = 1;
  int              cpl_head_shadow = 0;
  int              cpl_tail_shadow = 0;
  int              cpl_tail_now;
  bit              clear_seen = 0;
  bit              record_pending = 0;
  longint          fetch_start = 0;
  longint          measured_cycles = 0;
  logic   [ 255:0] first_record;
  int              full_waits = 0;
  bit              full_now = 0;
  bit              seq_busy = 0;
  int              seq_index = 0;
  int              seq_count = 0;
  bit              bench_quiet = 0;  // no engine traffic expected at all

  logic            d_rd_valid_last = 1'b0;
  logic            d_wr_valid_last = 1'b0;

  // descriptor port
  int              rd_state = 0;
  int              rd_wait = 0;
  logic   [AW-1:0] rd_addr_latched;
  bit              rd_done_with_word;

  // record port
  int              wr_state = 0;
  int              wr_wait = 0;
  bit              wr_fail;
  bit              hold_done = 0;

  // entries of a ring, log2 sizes above 12 act as 12
  function automatic int ring_size(logic [3:0] log2size);
    return 1 << (log2size > 4'd12 ? 12 : int'(log2size));
  endfunction

  // AXI4-Lite write observation
  logic   [  15:0] obs_awaddr;
  logic   [  31:0] obs_wdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_rd_ready        <= 1'b0;
      d_rdata_valid     <= 1'b0;
      d_rd_done         <= 1'b0;
      d_rd_err          <= 1'b0;
      d_wr_ready        <= 1'b0;
      d_wr_done         <= 1'b0;
      d_wr_err          <= 1'b0;
      dma_err_valid     <= 1'b0;
      cmd_ready         <= 1'b0;
      cpl_valid         <= 1'b0;
      cpl_status        <= 2'd0;
      rd_state          <= 0;
      wr_state          <= 0;
      seq_busy          <= 0;
      record_pending    <= 0;
      clear_seen        <= 0;
      enable_shadow     <= 0;
      halt_expect       <= 0;
      fatal_expect      <= 0;
      irq_shadow        <= '0;
      irq_enable_shadow <= '0;
      cpl_size_shadow   <= 1;
      cpl_head_shadow   <= 0;
      cpl_tail_shadow   <= 0;
      attempt           <= 0;
    end else begin
      d_rd_ready    <= ($urandom_range(0, 3) != 0);
      d_wr_ready    <= ($urandom_range(0, 3) != 0);
      cmd_ready     <= ($urandom_range(0, 2) != 0);
      d_rdata_valid <= 1'b0;
      d_rd_done     <= 1'b0;
      d_rd_err      <= 1'b0;
      d_wr_done     <= 1'b0;
      d_wr_err      <= 1'b0;

      // error capture of sm_dma
      if (dma_err_clear) begin
        dma_err_valid <= 1'b0;
        clear_seen    <= 1;
        check_true("error clear outside a fetch start",
                   rd_state == 0 && !seq_busy && !record_pending);
      end

      // interrupt level
      check($sformatf("irq level (cmd %0d)", cur), irq, |(irq_shadow & irq_enable_shadow));

      // descriptor fetch
      if (d_rd_valid && rd_state == 0) begin
        check_true($sformatf("fetch allowed (cmd %0d)", cur),
                   enable_shadow && !halt_expect && !fatal_expect && !bench_quiet);
        check_true($sformatf("error clear before fetch (cmd %0d)", cur), clear_seen);
      end
      if (d_rd_valid && d_rd_ready && rd_state == 0) begin
        check($sformatf("descriptor address (cmd %0d)", cur), d_rd_addr, aw_bits(v_desc_addr(cur)));
        rd_addr_latched <= d_rd_addr;
        rd_state <= 1;
        rd_wait <= $urandom_range(1, 12);
        clear_seen <= 0;
        fetches++;
      end
      if (rd_state == 1) begin
        if (rd_wait == 0) begin
          d_rdata_valid <= 1'b1;
          d_rdata <= memory.exists(
              rd_addr_latched[AW-1:5]
          ) ? memory[rd_addr_latched[AW-1:5]] : 256'd0;
          rd_state <= 2;
          rd_wait <= $urandom_range(0, 3);
        end else begin
          rd_wait <= rd_wait - 1;
        end
      end
      if (rd_state == 2) begin
        if (rd_wait == 0) begin
          d_rdata_valid <= 1'b1;
          d_rdata <= memory.exists(
              rd_addr_latched[AW-1:5] + 1
          ) ? memory[rd_addr_latched[AW-1:5]+1] : 256'd0;
          rd_done_with_word = $urandom_range(0, 1) != 0;
          if (rd_done_with_word) begin
            d_rd_done <= 1'b1;
            d_rd_err  <= v_desc_err(cur);
            rd_state  <= 0;
          end else begin
            rd_state <= 3;
            rd_wait  <= $urandom_range(0, 4);
          end
          if (v_desc_err(cur)) begin
            dma_err_valid <= 1'b1;
            dma_err_addr  <= aw_bits(v_err_addr(cur));
            dma_err_resp  <= v_err_resp(cur);
            dma_err_write <= 1'b0;
          end
        end else begin
          rd_wait <= rd_wait - 1;
        end
      end
      if (rd_state == 3) begin
        if (rd_wait == 0) begin
          d_rd_done <= 1'b1;
          d_rd_err  <= v_desc_err(cur);
          rd_state  <= 0;
        end else begin
          rd_wait <= rd_wait - 1;
        end
      end
      if (d_rd_done && d_rd_err) begin
        record_pending <= 1;
      end

      // command to sm_seq
      if (cmd_valid && cmd_ready) begin
        check_true($sformatf("command handed over once (cmd %0d)", cur), !seq_busy && !v_desc_err(
                   cur));
        check($sformatf("cmd_opcode (cmd %0d)", cur), cmd_opcode, v_opcode(cur));
        check($sformatf("cmd_set (cmd %0d)", cur), cmd_set, v_set(cur));
        check($sformatf("cmd_addr_a (cmd %0d)", cur), cmd_addr_a, aw_bits(exp_cmd(cur)));
        check($sformatf("cmd_addr_b (cmd %0d)", cur), cmd_addr_b, aw_bits(exp_cmd(cur) >> 64));
        check($sformatf("cmd_addr_key (cmd %0d)", cur), cmd_addr_key, aw_bits(exp_cmd(cur) >> 128));
        check($sformatf("cmd_addr_out (cmd %0d)", cur), cmd_addr_out, aw_bits(exp_cmd(cur) >> 192));
        check($sformatf("cmd_galois (cmd %0d)", cur), cmd_galois, exp_galois(cur));
        seq_busy  <= 1;
        seq_index <= cur;
        seq_count <= v_delay(cur) + 3;
      end
      if (seq_busy && !cpl_valid) begin
        if (seq_count == 2 && v_status(seq_index) == 2'd1) begin
          dma_err_valid <= 1'b1;
          dma_err_addr  <= aw_bits(v_err_addr(seq_index));
          dma_err_resp  <= v_err_resp(seq_index);
          dma_err_write <= v_err_write(seq_index);
        end
        if (seq_count == 0) begin
          cpl_valid  <= 1'b1;
          cpl_status <= v_status(seq_index);
        end else begin
          seq_count <= seq_count - 1;
        end
      end
      if (cpl_valid && cpl_ready) begin
        cpl_valid      <= 1'b0;
        seq_busy       <= 0;
        record_pending <= 1;
      end

      // completion ring room
      full_now = ((cpl_tail_shadow + 1) % cpl_size_shadow) == cpl_head_shadow;
      if (record_pending && full_now && !d_wr_valid) begin
        full_waits++;
      end

      // record write
      if (d_wr_valid && wr_state == 0) begin
        check_true($sformatf("record only with room (cmd %0d)", cur), !full_now);
        check_true($sformatf("record after status (cmd %0d)", cur),
                   record_pending && !fatal_expect);
      end
      if (d_wr_valid && d_wr_ready && wr_state == 0) begin
        check($sformatf("record address (cmd %0d)", cur), d_wr_addr, aw_bits(v_rec_addr(cur)));
        if (attempt == 0) begin
          check($sformatf("record (cmd %0d)", cur), d_wr_data & ~(256'hFFFFFFFF << 64), exp_record(
                cur));
          check($sformatf("record cycles (cmd %0d)", cur), d_wr_data[95:64],
                d_wr_valid_last ? measured_cycles[31:0] : 32'(cycle - fetch_start));
          first_record <= d_wr_data;
        end else begin
          check($sformatf("rewritten record (cmd %0d)", cur), d_wr_data, first_record);
        end
        wr_state <= 1;
        wr_wait  <= $urandom_range(1, 10);
      end
      if (wr_state == 1) begin
        if (hold_done) begin
          wr_wait <= 0;
        end else if (wr_wait == 0) begin
          wr_fail = attempt < v_rec_fails(cur);
          d_wr_done <= 1'b1;
          d_wr_err  <= wr_fail;
          wr_state  <= 0;
          // sm_dma keeps the first error since its clear
          if (wr_fail && !dma_err_valid) begin
            dma_err_valid <= 1'b1;
            dma_err_addr  <= aw_bits(v_rec_addr(cur));
            dma_err_resp  <= v_rec_err_resp(cur);
            dma_err_write <= 1'b1;
          end
        end else begin
          wr_wait <= wr_wait - 1;
        end
      end

      // record outcome, seen by the engine in this cycle
      if (d_wr_done) begin
        if (d_wr_err) begin
          fatal_expect <= 1;
          irq_shadow[2] <= 1'b1;
          attempt <= attempt + 1;
        end else begin
          memory[d_wr_addr[AW-1:5]] = first_record;
          record_pending  <= 0;
          cpl_tail_shadow <= (cpl_tail_shadow + 1) % cpl_size_shadow;
          irq_shadow[0]   <= 1'b1;
          if (v_status(cur) != 2'd0) begin
            halt_expect   <= 1;
            irq_shadow[1] <= 1'b1;
          end
          attempt <= 0;
          records++;
          cur <= cur + 1;
        end
      end

      // register writes as the engine sees them, after the response
      if (s_axil_awvalid && s_axil_awready) begin
        obs_awaddr <= s_axil_awaddr;
        obs_wdata  <= s_axil_wdata;
      end
      if (s_axil_bvalid && s_axil_bready && s_axil_bresp == OKAY) begin
        case ({obs_awaddr[15:2], 2'b00})
          R_CTRL: begin
            enable_shadow <= obs_wdata[0];
            if (obs_wdata[1] && halt_expect) halt_expect <= 0;
            if (obs_wdata[2] && fatal_expect) fatal_expect <= 0;
          end
          R_IRQ_STATUS: begin
            irq_shadow <= (irq_shadow & ~obs_wdata[2:0]) |
                          {d_wr_done && d_wr_err, d_wr_done && !d_wr_err && v_status(cur) != 2'd0,
                d_wr_done && !d_wr_err};
          end
          R_IRQ_ENABLE: irq_enable_shadow <= obs_wdata[2:0];
          R_CPL_HEAD: cpl_head_shadow <= int'(obs_wdata) % cpl_size_shadow;
          // A new size keeps the index bits below it. A record response in
          // the same cycle steps the tail within the old size first.
          R_CPL_LOG2SIZE: begin
            cpl_tail_now = cpl_tail_shadow;
            if (d_wr_done && !d_wr_err) cpl_tail_now = (cpl_tail_now + 1) % cpl_size_shadow;
            cpl_size_shadow <= ring_size(obs_wdata[3:0]);
            cpl_head_shadow <= cpl_head_shadow % ring_size(obs_wdata[3:0]);
            cpl_tail_shadow <= cpl_tail_now % ring_size(obs_wdata[3:0]);
          end
          default: ;
        endcase
      end
    end
  end

  // cycles from the first fetch request to the first record request
  always @(posedge clk) begin
    d_rd_valid_last <= d_rd_valid;
    d_wr_valid_last <= d_wr_valid;
    if (d_rd_valid && !d_rd_valid_last) fetch_start <= cycle;
    if (d_wr_valid && !d_wr_valid_last && attempt == 0) measured_cycles <= cycle - fetch_start;
  end

  // table read ports
  bit ports_check = 0;
  logic [4:0] tbla_last;
  logic [4:0] tblb_last;
  logic crd_valid_d1 = 1'b0;
  logic crd_valid_d2 = 1'b0;
  logic [12:0] crd_addr_d1;
  logic [12:0] crd_addr_d2;
  int crd_reads = 0;

  function automatic logic [31:0] prime_word(int entry, int word);
    return primes_vec[8*entry+word][63:32];
  endfunction

  function automatic logic [31:0] set_word(int index, int word);
    return sets_vec[8*index+word][63:32];
  endfunction

  always @(posedge clk) begin
    tbla_last <= tbla_entry;
    tblb_last <= tblb_entry;
    crd_valid_d1 <= crd_valid;
    crd_valid_d2 <= crd_valid_d1;
    crd_addr_d1 <= crd_addr;
    crd_addr_d2 <= crd_addr_d1;
    if (ports_check) begin
      check("tbla_p", tbla_p, prime_word(tbla_last, 0));
      check("tbla_mu", tbla_mu, prime_word(tbla_last, 1));
      check("tbla_psi", tbla_psi, prime_word(tbla_last, 2));
      check("tbla_psi_inv", tbla_psi_inv, prime_word(tbla_last, 3));
      check("tbla_n_inv", tbla_n_inv, prime_word(tbla_last, 4));
      check("tbla_p_inv", tbla_p_inv, prime_word(tbla_last, 5));
      check("tbla_half_p", tbla_half_p, prime_word(tbla_last, 6));
      check("tblb_p", tblb_p, prime_word(tblb_last, 0));
      check("tblb_mu", tblb_mu, prime_word(tblb_last, 1));
      check("tblb_half_p", tblb_half_p, prime_word(tblb_last, 6));
      check("set_cfg", set_cfg, set_word(set_sel, 0));
      check("set_t", set_t, set_word(set_sel, 1));
      check("set_bases", set_bases, set_word(set_sel, 2));
      check("set_consts", set_consts, set_word(set_sel, 3));
      if (crd_valid_d2 && const_known[crd_addr_d2]) begin
        check($sformatf("crd_data %04h", crd_addr_d2), crd_data, const_image[crd_addr_d2]);
        crd_reads++;
      end
    end
    tbla_entry <= 5'($urandom);
    tblb_entry <= 5'($urandom);
    set_sel    <= 3'($urandom);
    crd_valid  <= ($urandom_range(0, 1) == 1);
    crd_addr   <= consts_vec[$urandom_range(0, nconsts - 1)][44:32];
  end

  // host sequences

  // reset with an AXI4-Lite write and read in the first cycle after it
  task automatic reset_and_first_access(input logic [15:0] waddr, input logic [31:0] wdata);
    bit aw_seen;
    bit ar_seen;
    @(negedge clk);
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    repeat (4) begin
      @(posedge clk);
      check_true("no READY or VALID in reset",
                 !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
                 !s_axil_rvalid && !d_rd_valid && !d_wr_valid && !cmd_valid && !cpl_ready &&
                 !dma_err_clear);
    end
    @(negedge clk);
    rst_n = 1'b1;
    s_axil_awaddr = waddr;
    s_axil_wdata = wdata;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_araddr = R_ID;
    s_axil_arvalid = 1'b1;
    @(posedge clk);
    aw_seen = s_axil_awready && s_axil_wready;
    ar_seen = s_axil_arready;
    check_true("write accepted in the first cycle after reset", aw_seen);
    check_true("read accepted in the first cycle after reset", ar_seen);
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
    fork
      begin
        while (!s_axil_bvalid) @(posedge clk);
        check("first write response", s_axil_bresp, OKAY);
      end
      begin
        while (!s_axil_rvalid) @(posedge clk);
        check("first read data", s_axil_rdata, expected_id());
        check("first read response", s_axil_rresp, OKAY);
      end
    join
    @(negedge clk);
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
  endtask

  task automatic check_reset_values(input logic [15:0] skip);
    for (int r = 0; r < nregs; r++) begin
      if (regs_vec[r][87:72] != skip) begin
        read_check(regs_vec[r][87:72], regs_vec[r][71:40]);
      end
    end
    for (int w = 0; w < NSETWORDS; w++) begin
      read_check(R_SET + 16'(4 * w), 32'd0);
    end
  endtask

  task automatic check_access_types();
    logic [31:0] value;
    logic [1:0] resp;
    logic [15:0] offset;
    logic [31:0] mask;
    logic [31:0] reset;
    int kind;
    for (int r = 0; r < nregs; r++) begin
      offset = regs_vec[r][87:72];
      reset  = regs_vec[r][71:40];
      mask   = regs_vec[r][39:8];
      kind   = int'(regs_vec[r][7:0]);
      value  = $urandom;
      if (kind == 1) begin
        write_ok(offset, value);
        read_check(offset, value & mask);
        write_ok(offset, ~value);
        read_check(offset, ~value & mask);
        write_ok(offset, 32'd0);
      end else if (kind == 0) begin
        write_ok(offset, value);
        read_check(offset, reset);
      end
    end

    // ENABLE reads back, RESUME and FATAL_CLEAR read zero
    write_ok(R_CTRL, 32'hFFFF_FFFE);
    read_check(R_CTRL, 32'd0);
    read_check(R_STATUS, 32'd0);
    write_ok(R_CTRL, 32'h0000_0007);
    read_check(R_CTRL, 32'd1);
    write_ok(R_CTRL, 32'd0);
    read_check(R_CTRL, 32'd0);

    // IRQ_STATUS is W1C with nothing to clear
    write_ok(R_IRQ_STATUS, 32'hFFFF_FFFF);
    read_check(R_IRQ_STATUS, 32'd0);

    // ring sizes and index masking
    write_ok(R_CMD_LOG2SIZE, 32'hFFFF_FFF5);
    read_check(R_CMD_LOG2SIZE, 32'h5);
    write_ok(R_CMD_TAIL, 32'hFFFF_FFFF);
    read_check(R_CMD_TAIL, 32'h1F);
    read_check(R_STATUS, ST_ACTIVE);
    write_refused(R_SET, 32'h1234);
    write_ok(R_CMD_LOG2SIZE, 32'hC);
    read_check(R_CMD_TAIL, 32'h1F);
    write_ok(R_CMD_LOG2SIZE, 32'h5);
    write_ok(R_CMD_TAIL, 32'h20);
    read_check(R_CMD_TAIL, 32'h0);
    read_check(R_STATUS, 32'd0);
    write_ok(R_CMD_LOG2SIZE, 32'h0);
    write_ok(R_CMD_TAIL, 32'h3);
    read_check(R_CMD_TAIL, 32'h0);
    read_check(R_STATUS, 32'd0);
    write_ok(R_CMD_LOG2SIZE, 32'hC);
    write_ok(R_CMD_TAIL, 32'hABCD);
    read_check(R_CMD_TAIL, 32'hBCD);
    write_ok(R_CMD_TAIL, 32'h0);
    write_ok(R_CMD_LOG2SIZE, 32'h0);
    write_ok(R_CPL_LOG2SIZE, 32'h2);
    read_check(R_CPL_LOG2SIZE, 32'h2);
    write_ok(R_CPL_HEAD, 32'hFFFF_FFFF);
    read_check(R_CPL_HEAD, 32'h3);
    write_ok(R_CPL_LOG2SIZE, 32'hC);
    read_check(R_CPL_HEAD, 32'h3);
    write_ok(R_CPL_LOG2SIZE, 32'h2);
    write_ok(R_CPL_HEAD, 32'h0);
    write_ok(R_CPL_LOG2SIZE, 32'h0);
    read_check(R_STATUS, 32'd0);

    // an offset that is not word aligned acts on the word that contains it
    write_ok(R_IRQ_ENABLE + 16'd3, 32'h5);
    read_check(R_IRQ_ENABLE, 32'h5);
    read_check(R_IRQ_ENABLE + 16'd2, 32'h5);
    write_ok(R_IRQ_ENABLE + 16'd1, 32'h0);
    read_check(R_IRQ_ENABLE + 16'd1, 32'h0);
    read_check(R_ID + 16'd3, expected_id());
    write_ok(R_CMD_BASE_LO + 16'd2, 32'hCAFE_F00D);
    read_check(R_CMD_BASE_LO + 16'd1, 32'hCAFE_F00D);
    write_ok(R_CMD_BASE_LO + 16'd3, 32'h0);
    read_check(R_CMD_BASE_LO, 32'h0);
    write_ok(R_CTRL + 16'd1, 32'h1);
    read_check(R_CTRL + 16'd2, 32'h1);
    write_ok(R_CTRL + 16'd3, 32'h0);
    read_check(R_CTRL, 32'h0);
    write_ok(16'h001C + 16'd3, 32'hFFFF_FFFF);
    read_check(16'h001C + 16'd2, 32'h0);

    // unmapped offsets
    for (int u = 0; u < nunmapped; u++) begin
      write_ok(unmapped_vec[u], $urandom);
      read_check(unmapped_vec[u], 32'd0);
    end
    check_reset_values(16'hFFFF);
  endtask

  task automatic load_tables();
    for (int w = 0; w < NSETWORDS; w++) begin
      write_ok(R_SET + 16'(4 * w), sets_vec[w][31:0]);
    end
    for (int w = 0; w < NPRIMEWORDS; w++) begin
      write_ok(R_PRIME + 16'(4 * w), primes_vec[w][31:0]);
    end
    for (int c = 0; c < nconsts; c++) begin
      write_ok(R_CONST + 16'(4 * consts_vec[c][44:32]), consts_vec[c][31:0]);
      const_image[consts_vec[c][44:32]] = consts_vec[c][31:0];
      const_known[consts_vec[c][44:32]] = 1;
    end
  endtask

  task automatic check_tables();
    for (int w = 0; w < NSETWORDS; w++) begin
      read_check(R_SET + 16'(4 * w), sets_vec[w][63:32]);
    end
    for (int w = 0; w < NPRIMEWORDS; w++) begin
      read_check(R_PRIME + 16'(4 * w), primes_vec[w][63:32]);
    end
    for (int c = 0; c < nconsts; c++) begin
      read_check(R_CONST + 16'(4 * consts_vec[c][44:32]), consts_vec[c][31:0]);
    end
  endtask

  // Every start cycle of AW, W, AR and BREADY within a few cycles, on one
  // word. The read must return the new value exactly when its AR handshake
  // comes in the cycle of the write's B handshake or later. A doorbell sweep
  // writes CMD_TAIL and reads STATUS.ACTIVE instead.
  task automatic sweep_word(input logic [15:0] waddr, input logic [31:0] mask, input bit doorbell,
                            input string name);
    logic [15:0] raddr;
    logic [31:0] current;
    logic [31:0] value;
    logic [31:0] next;
    logic [31:0] data;
    int order;
    int b_to_ar;
    int seen[5];
    int next_to_b[2];
    int bready_at[3] = '{0, 2, 4};
    raddr = doorbell ? R_STATUS : waddr;
    value = doorbell ? 32'd0 : $urandom;
    write_ok(waddr, value);
    current = value & mask;
    read_check(raddr, current);
    foreach (seen[k]) seen[k] = 0;
    foreach (next_to_b[k]) next_to_b[k] = 0;
    for (int aw_at = 0; aw_at < 3; aw_at++) begin
      for (int w_at = 0; w_at < 3; w_at++) begin
        for (int ar_at = 0; ar_at < 8; ar_at++) begin
          foreach (bready_at[b]) begin
            if (doorbell) begin
              value = current == 32'd0 ? $urandom_range(1, 3) : 32'd0;
              next  = value != 32'd0 ? ST_ACTIVE : 32'd0;
            end else begin
              do value = $urandom; while ((value & mask) == current);
              next = value & mask;
            end
            write_read_timed(waddr, value, raddr, aw_at, w_at, ar_at, bready_at[b], data, order,
                             b_to_ar);
            seen[order]++;
            if (b_to_ar == -1 || b_to_ar == 0) next_to_b[b_to_ar+1]++;
            check($sformatf("%s read %s", name, order_name(order)), data,
                  order >= ORDER_WITH_RESPONSE ? next : current);
            current = next;
          end
        end
      end
    end
    foreach (seen[k]) begin
      check_true($sformatf("%s read %s exercised", name, order_name(k)), seen[k] > 0);
    end

    // reads in the cycle before B and with it
    check_true($sformatf("%s read one cycle before B exercised", name), next_to_b[0] > 0);
    check_true($sformatf("%s read with B exercised", name), next_to_b[1] > 0);
  endtask

  // Runs while the ring is idle and the tables are loaded, with the crd port
  // busy every other cycle on average, and leaves the tables as loaded.
  task automatic check_write_read_order();
    int w;
    int c;
    logic [15:0] const_addr;
    sweep_word(R_WS_BASE_LO, 32'hFFFF_FFFF, 0, "WS_BASE_LO");
    sweep_word(R_IRQ_ENABLE, 32'h7, 0, "IRQ_ENABLE");
    sweep_word(R_CMD_LOG2SIZE, 32'hF, 0, "CMD_LOG2SIZE");
    sweep_word(R_CTRL, 32'h1, 0, "CTRL");
    write_ok(R_CTRL, 32'h0);
    write_ok(R_CMD_LOG2SIZE, 32'h2);
    sweep_word(R_CMD_TAIL, ST_ACTIVE, 1, "CMD_TAIL doorbell, STATUS");
    write_ok(R_CMD_TAIL, 32'h0);
    write_ok(R_CMD_LOG2SIZE, 32'h0);
    write_ok(R_IRQ_ENABLE, 32'h0);

    // parameter-set T word, prime-table word and constant RAM word
    w = 8 * $urandom_range(0, 7) + 1;
    sweep_word(R_SET + 16'(4 * w), 32'h0003_FFFF, 0, "SET T");
    write_ok(R_SET + 16'(4 * w), sets_vec[w][31:0]);
    w = 8 * $urandom_range(0, 31) + $urandom_range(0, 6);
    sweep_word(R_PRIME + 16'(4 * w), 32'hFFFF_FFFF, 0, "PRIME");
    write_ok(R_PRIME + 16'(4 * w), primes_vec[w][31:0]);
    c = $urandom_range(0, nconsts - 1);
    const_addr = R_CONST + 16'(4 * consts_vec[c][44:32]);
    sweep_word(const_addr, 32'hFFFF_FFFF, 0, "CONST");
    write_ok(const_addr, consts_vec[c][31:0]);
  endtask

  task automatic configure_rings();
    write_ok(R_CMD_BASE_LO, cmd_base[31:0]);
    write_ok(R_CMD_BASE_HI, cmd_base[63:32]);
    write_ok(R_CMD_LOG2SIZE, cmd_log2);
    write_ok(R_CPL_BASE_LO, cpl_base[31:0]);
    write_ok(R_CPL_BASE_HI, cpl_base[63:32]);
    write_ok(R_CPL_LOG2SIZE, cpl_log2);
    write_ok(R_WS_BASE_LO, ws_base_cfg[31:0]);
    write_ok(R_WS_BASE_HI, ws_base_cfg[63:32]);
    check("ws_base", ws_base, ws_base_cfg[AW-1:0]);
    write_ok(R_IRQ_ENABLE, 32'h7);
    write_ok(R_CTRL, 32'h1);
  endtask

  task automatic post(input int index);
    memory[word_index(v_desc_addr(index))]   = desc0(index);
    memory[word_index(v_desc_addr(index))+1] = desc1(index);
  endtask

  // refused table accesses while a command runs
  task automatic probe_locked(input int index);
    logic [31:0] data;
    logic [1:0] resp;
    int w;
    int c;
    read_check(R_STATUS, ST_ACTIVE | ST_RUNNING);
    w = $urandom_range(0, NSETWORDS - 1);
    write_refused(R_SET + 16'(4 * w), ~sets_vec[w][31:0]);
    w = $urandom_range(0, NPRIMEWORDS - 1);
    write_refused(R_PRIME + 16'(4 * w), ~primes_vec[w][31:0]);
    c = $urandom_range(0, nconsts - 1);
    write_refused(R_CONST + 16'(4 * consts_vec[c][44:32]), ~consts_vec[c][31:0]);
    axil_read(R_CONST + 16'(4 * consts_vec[c][44:32]), data, resp);
    check("locked CONST read response", resp, SLVERR);
    check("locked CONST read data", data, 32'd0);
    w = $urandom_range(0, NSETWORDS - 1);
    read_check(R_SET + 16'(4 * w), sets_vec[w][63:32]);
    read_check(R_IRQ_ENABLE, {29'd0, irq_enable_shadow});
    check_true($sformatf("probe inside command %0d", index), seq_busy && seq_index == index);
  endtask

  task automatic check_err_regs(input int index);
    logic [63:0] addr;
    addr = exp_err_addr(index);
    read_check(R_ERR_INFO, exp_err_info(index));
    read_check(R_ERR_ADDR_LO, addr[31:0]);
    read_check(R_ERR_ADDR_HI, 32'(aw_bits(addr) >> 32));
  endtask

  // wait until command index has its record, with a limit
  task automatic wait_record(input int index, input string what);
    longint start;
    start = cycle;
    while (cur <= index && cycle - start < 20000) @(posedge clk);
    check_true($sformatf("%s (cmd %0d)", what, index), cur > index);
  endtask

  // Holds the next record write and releases it so that the response of a
  // register write falls in the cycle of the record's write response. Returns
  // whether it did, and the record's error flag in that cycle.
  task automatic write_in_record_cycle(input logic [15:0] addr, input logic [31:0] value,
                                       input string what, output bit together,
                                       output bit record_err);
    hold_done = 1;
    while (wr_state != 1) @(posedge clk);
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_wdata   = value;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    @(posedge clk);
    check_true({what, " accepted"}, s_axil_awready && s_axil_wready);
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    while (!s_axil_bvalid) @(posedge clk);
    @(negedge clk);
    hold_done = 0;
    @(negedge clk);
    s_axil_bready = 1'b1;
    @(posedge clk);
    together   = s_axil_bvalid && d_wr_done;
    record_err = d_wr_err;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  // A RESUME (or a FATAL_CLEAR) whose response handshake falls in the cycle
  // of the record write response that halts the ring (or fails) is ignored.
  task automatic ctrl_same_cycle_as_record(input int index);
    bit together;
    bit record_err;
    logic [31:0] data;
    logic [31:0] value;
    value = v_rec_err(index) ? 32'h5 : 32'h3;

    // room for the record
    read_value(R_CPL_TAIL, data);
    write_ok(R_CPL_HEAD, data);

    write_in_record_cycle(R_CTRL, value, "CTRL write", together, record_err);
    check_true($sformatf("CTRL response in the record cycle (cmd %0d)", index), together);
    wait_cycles(5);
    read_value(R_STATUS, data);
    if (v_rec_err(index)) begin
      check($sformatf("FATAL after FATAL_CLEAR in the failing cycle (cmd %0d)", index),
            data & ST_FATAL, ST_FATAL);
    end else begin
      check($sformatf("HALTED after RESUME in the halting cycle (cmd %0d)", index),
            data & ST_HALTED, ST_HALTED);
    end
  endtask

  // A write with a side effect against a read that shows it. The response
  // comes in step 4, and the read is taken one step before it or with it. No
  // engine event can touch the masked bits that soon.
  int side_seen[5];

  task automatic side_effect_timed(input logic [15:0] waddr, input logic [31:0] value,
                                   input logic [15:0] raddr, input logic [31:0] mask,
                                   input logic [31:0] old_value, input logic [31:0] new_value,
                                   input int parity, input string what);
    logic [31:0] data;
    int order;
    int b_to_ar;
    write_read_timed(waddr, value, raddr, 0, 0, 3 + parity % 2, 4, data, order, b_to_ar);
    side_seen[order]++;
    check($sformatf("%s, read %s", what, order_name(order)), data & mask,
          order >= ORDER_WITH_RESPONSE ? new_value : old_value);
  endtask

  task automatic handle_halt();
    int index;
    int w;
    int c;
    logic [31:0] data;
    logic [31:0] status;
    index = cur - 1;
    wait_cycles($urandom_range(20, 60));
    read_check(R_STATUS, (cur != posted ? ST_ACTIVE : 32'd0) | ST_HALTED);
    read_value(R_IRQ_STATUS, data);
    check_true("IRQ_STATUS.HALT after a failed command", data[1]);
    check_err_regs(index);
    read_check(R_CMD_HEAD, (index + 1) % cmd_size);

    // FATAL_CLEAR and writes to the error registers change nothing while halted
    write_ok(R_ERR_INFO, $urandom);
    write_ok(R_ERR_ADDR_LO, $urandom);
    write_ok(R_CTRL, 32'h5);
    wait_cycles(20);
    read_check(R_STATUS, (cur != posted ? ST_ACTIVE : 32'd0) | ST_HALTED);
    check_err_regs(index);

    // tables are writable while halted
    w = $urandom_range(0, NSETWORDS - 1);
    write_ok(R_SET + 16'(4 * w), sets_vec[w][31:0]);
    c = $urandom_range(0, nconsts - 1);
    read_check(R_CONST + 16'(4 * consts_vec[c][44:32]), consts_vec[c][31:0]);
    write_ok(R_CONST + 16'(4 * consts_vec[c][44:32]), consts_vec[c][31:0]);

    read_value(R_IRQ_STATUS, data);
    side_effect_timed(R_IRQ_STATUS, 32'h2, R_IRQ_STATUS, 32'h7, data, data & ~32'h2,
                      halts_handled, "IRQ_STATUS against a W1C of HALT");
    status = (cur != posted ? ST_ACTIVE : 32'd0) | ST_HALTED;
    if (resumes_disabled == 0 || $urandom_range(0, 1) == 1) begin
      // RESUME with ENABLE clear leaves HALTED, fetches nothing and keeps the error
      side_effect_timed(R_CTRL, 32'h2, R_STATUS, 32'hF, status, status & ~ST_HALTED,
                        halts_handled + 1, "STATUS against RESUME with ENABLE clear");
      wait_cycles(20);
      read_check(R_STATUS, cur != posted ? ST_ACTIVE : 32'd0);
      check_err_regs(index);
      write_ok(R_CTRL, 32'h1);
      resumes_disabled++;
    end else begin
      side_effect_timed(R_CTRL, 32'h3, R_STATUS, ST_HALTED, ST_HALTED, 32'd0, halts_handled + 1,
                        "STATUS.HALTED against RESUME");
    end
    halts_handled++;
  endtask

  task automatic handle_fatal();
    int index;
    logic [31:0] data;
    index = cur;
    // a rewrite that fails again keeps the error of the first failure
    if (attempt > 1) refatals++;
    // after an AXI error of the command the registers keep that error
    if (v_status(index) == 2'd1) late_fatals++;
    wait_cycles($urandom_range(20, 60));
    read_check(R_STATUS, ST_ACTIVE | ST_FATAL);
    read_value(R_IRQ_STATUS, data);
    check_true("IRQ_STATUS.FATAL after a failed record", data[2]);
    read_check(R_CMD_HEAD, v_slot(index));
    read_check(R_CPL_TAIL, v_cpl_slot(index));
    check_err_regs(index);
    write_refused(R_SET, 32'h0);

    // RESUME and writes to the error registers change nothing while fatal
    write_ok(R_ERR_INFO, $urandom);
    write_ok(R_ERR_ADDR_HI, $urandom);
    write_ok(R_CTRL, 32'h3);
    wait_cycles(30);
    read_check(R_STATUS, ST_ACTIVE | ST_FATAL);
    read_check(R_CMD_HEAD, v_slot(index));
    read_check(R_CPL_TAIL, v_cpl_slot(index));
    check_err_regs(index);
    read_value(R_IRQ_STATUS, data);
    side_effect_timed(R_IRQ_STATUS, 32'h4, R_IRQ_STATUS, 32'h7, data, data & ~32'h4,
                      fatals_handled, "IRQ_STATUS against a W1C of FATAL");
    if (attempt >= v_rec_fails(index) && (clears_disabled == 0 || $urandom_range(0, 1) == 1)) begin
      // FATAL_CLEAR with ENABLE clear still writes the record again, and the
      // error stays until the next fetch
      side_effect_timed(R_CTRL, 32'h4, R_STATUS, ST_FATAL, ST_FATAL, 32'd0, fatals_handled + 1,
                        "STATUS.FATAL against FATAL_CLEAR with ENABLE clear");
      wait_record(index, "record rewrite with ENABLE clear");
      wait_cycles(20);
      read_check(R_STATUS, (cur != posted ? ST_ACTIVE : 32'd0) |
                 (v_status(index) != 2'd0 ? ST_HALTED : 32'd0));
      check_err_regs(index);
      write_ok(R_CTRL, 32'h1);
      clears_disabled++;
    end else begin
      side_effect_timed(R_CTRL, 32'h5, R_STATUS, ST_FATAL, ST_FATAL, 32'd0, fatals_handled + 1,
                        "STATUS.FATAL against FATAL_CLEAR");
    end
    fatals_handled++;
  endtask

  task automatic run_main();
    logic [31:0] status;
    logic [31:0] data;
    int batch;
    int last_cur;
    int stall;
    longint start;
    start = cycle;
    stall = 0;
    last_cur = 0;
    while (cur < nmain) begin
      // post a batch and ring the doorbell
      batch = $urandom_range(0, 3);
      if (batch > 0 && posted < nmain && posted - cur < cmd_size - 1) begin
        while (batch > 0 && posted < nmain && posted - cur < cmd_size - 1) begin
          post(posted);
          posted++;
          batch--;
        end
        write_ok(R_CMD_TAIL, posted % cmd_size);
        if ($urandom_range(0, 3) == 0) write_ok(R_CMD_TAIL, posted % cmd_size);
      end

      // consume records, sometimes late so that the completion ring fills
      if ($urandom_range(0, 5) == 0) begin
        read_value(R_CPL_TAIL, data);
        wait_cycles($urandom_range(0, 150));
        write_ok(R_CPL_HEAD, data);
      end

      // interrupt bookkeeping
      if ($urandom_range(0, 7) == 0) write_ok(R_IRQ_STATUS, 32'h1);
      if ($urandom_range(0, 15) == 0) write_ok(R_IRQ_ENABLE, $urandom_range(0, 7));
      if ($urandom_range(0, 15) == 0) write_ok(R_IRQ_ENABLE, 32'h7);

      // refusal while a command runs
      if (seq_busy && (v_flags(
              seq_index
          ) & FLAG_PROBE_LOCKED) != 0 && probed_index != seq_index) begin
        probed_index = seq_index;
        probe_locked(seq_index);
        probes_done++;
      end

      // ENABLE cleared while a command runs, which completes with no fetch after it
      if (seq_busy && (v_flags(seq_index) & FLAG_DISABLE) != 0 && disabled_index != seq_index) begin
        disabled_index = seq_index;
        if (posted == seq_index + 1 && posted < nmain) begin
          post(posted);
          posted++;
          write_ok(R_CMD_TAIL, posted % cmd_size);
        end
        write_ok(R_CTRL, 32'h0);
        while (cur <= disabled_index) begin
          read_value(R_CPL_TAIL, data);
          write_ok(R_CPL_HEAD, data);
        end
        wait_cycles(100);
        read_value(R_STATUS, status);
        check("STATUS with ENABLE clear", status & ~ST_HALTED, (posted != cur) ? ST_ACTIVE : 32'd0);
        check("no fetch with ENABLE clear", cur, disabled_index + 1);
        write_ok(R_CTRL, 32'h1);
        disables_done++;
      end

      // RESUME and FATAL_CLEAR while the command runs are not remembered
      if (seq_busy && (v_flags(seq_index) & FLAG_STRAY_CTRL) != 0 && stray_index != seq_index) begin
        stray_index = seq_index;
        write_ok(R_CTRL, 32'h7);
        read_value(R_STATUS, status);
        check($sformatf("STATUS after a stray RESUME and FATAL_CLEAR (cmd %0d)", stray_index),
              status & (ST_RUNNING | ST_HALTED | ST_FATAL), ST_RUNNING);
        while (cur <= stray_index && cycle - start < 1000000) begin
          read_value(R_CPL_TAIL, data);
          write_ok(R_CPL_HEAD, data);
        end
        check_true($sformatf("record after a stray RESUME (cmd %0d)", stray_index),
                   cur > stray_index);
        // a failed command halts the ring before the next one can start
        if (v_status(stray_index) != 2'd0) begin
          read_value(R_STATUS, status);
          check($sformatf("HALTED after a stray RESUME (cmd %0d)", stray_index),
                status & ST_HALTED, ST_HALTED);
        end
        strays_done++;
      end

      // RESUME or FATAL_CLEAR in the very cycle of the halt or fatal error
      if (seq_busy && (v_flags(seq_index) & FLAG_SAME_CYCLE) != 0 && same_index != seq_index) begin
        same_index = seq_index;
        ctrl_same_cycle_as_record(same_index);
        same_cycles_done++;
      end

      read_value(R_STATUS, status);
      if ((status & ST_HALTED) != 0) handle_halt();
      if ((status & ST_FATAL) != 0) handle_fatal();

      if (cur == last_cur) begin
        stall++;
        if (stall > 2000) begin
          check_true($sformatf("progress at command %0d", cur), 0);
          break;
        end
      end else begin
        stall = 0;
        last_cur = cur;
      end
      wait_cycles($urandom_range(0, 8));
    end
    // let the last record land
    read_value(R_STATUS, status);
    if ((status & ST_HALTED) != 0) handle_halt();
    $display(
        "main run: %0d commands in %0d cycles, %0d fetches, %0d halts, %0d fatal, %0d probes, %0d disables, %0d full-ring wait cycles",
        cur, cycle - start, fetches, halts_handled, fatals_handled, probes_done, disables_done,
        full_waits);
    $display(
        "main run: %0d stray CTRL writes, %0d in the record cycle, %0d RESUME and %0d FATAL_CLEAR with ENABLE clear, %0d refused rewrites",
        strays_done, same_cycles_done, resumes_disabled, clears_disabled, refatals);
  endtask

  task automatic check_interrupts();
    logic [31:0] data;
    write_ok(R_IRQ_ENABLE, 32'h0);
    check_true("irq low with nothing enabled", !irq);
    read_value(R_IRQ_STATUS, data);
    check_true("RECORD pending after the run", data[0]);
    write_ok(R_IRQ_STATUS, 32'h0);
    read_check(R_IRQ_STATUS, data);
    write_ok(R_IRQ_ENABLE, 32'h1);
    wait_cycles(1);
    check_true("irq high with RECORD enabled", irq);
    write_ok(R_IRQ_ENABLE, 32'h6);
    wait_cycles(1);
    check("irq with RECORD masked", irq, |(data[2:1]));
    write_ok(R_IRQ_STATUS, 32'h7);
    read_check(R_IRQ_STATUS, 32'h0);
    write_ok(R_IRQ_ENABLE, 32'h7);
    wait_cycles(1);
    check_true("irq low after W1C", !irq);
  endtask

  // a W1C of RECORD in the same cycle as a record completes leaves it set
  task automatic record_and_w1c_same_cycle();
    bit together;
    bit record_err;
    logic [31:0] data;
    write_in_record_cycle(R_IRQ_STATUS, 32'h1, "W1C", together, record_err);
    check_true("W1C response in the record cycle", together && !record_err);
    read_value(R_IRQ_STATUS, data);
    check_true("RECORD set in the W1C cycle stays set", data[0]);
  endtask

  // a command is in flight when reset comes, then the ring starts over
  task automatic run_reset_and_after();
    int index;
    logic [31:0] data;
    index = nmain;
    post(index);
    posted++;
    write_ok(R_CMD_TAIL, posted % cmd_size);
    while (!seq_busy) @(posedge clk);
    wait_cycles(5);
    bench_quiet = 0;
    reset_and_first_access(R_WS_BASE_LO, 32'h1234_5000);
    cur = nmain + 1;
    check_reset_values(R_WS_BASE_LO);
    read_check(R_WS_BASE_LO, 32'h1234_5000);
    write_ok(R_CTRL, 32'h0);
    configure_rings();
    load_tables();
    for (int i = nmain + 1; i < first_resize; i++) begin
      post(i);
    end
    write_ok(R_CMD_TAIL, first_resize - nmain - 1);
    record_and_w1c_same_cycle();
    while (cur < first_resize) begin
      read_value(R_CPL_TAIL, data);
      write_ok(R_CPL_HEAD, data);
      read_value(R_STATUS, data);
      check_true("no halt after reset", !data[2]);
      if (data[2]) break;
    end
    wait_cycles(10);
    read_check(R_STATUS, 32'd0);
    read_check(R_CMD_HEAD, first_resize - nmain - 1);
    read_check(R_CPL_TAIL, first_resize - nmain - 1);
    for (int i = nmain + 1; i < first_resize; i++) begin
      check($sformatf("record in memory (cmd %0d)", i), memory[word_index(v_rec_addr(i)
            )] & ~(256'hFFFFFFFF << 64), exp_record(i));
    end
  endtask

  // Both rings of 2^resize_log2 entries take all but the last of the resize
  // commands, then each ring is cut to half its size and grown back. An index
  // keeps only the bits of the size in force, so all four indices end at the
  // entry of the last command and both rings stay empty until it is posted.
  task automatic run_resize();
    int used;
    int index;
    int fetched;
    int written;
    bit together;
    bit record_err;
    logic [63:0] base;
    used  = ncommands - first_resize - 1;
    index = v_slot(ncommands - 1);
    check_true("resize case in the vectors", used > 0 && v_cpl_slot(ncommands - 1) == index);

    // rings from reset, all but one entry used
    reset_and_first_access(R_CMD_LOG2SIZE, resize_log2);
    cur = first_resize;
    posted = first_resize;
    base = v_desc_addr(first_resize) - 64 * v_slot(first_resize);
    write_ok(R_CMD_BASE_LO, base[31:0]);
    write_ok(R_CMD_BASE_HI, base[63:32]);
    base = v_rec_addr(first_resize) - 32 * v_cpl_slot(first_resize);
    write_ok(R_CPL_BASE_LO, base[31:0]);
    write_ok(R_CPL_BASE_HI, base[63:32]);
    write_ok(R_CPL_LOG2SIZE, resize_log2);
    write_ok(R_IRQ_ENABLE, 32'h7);
    write_ok(R_CTRL, 32'h1);
    for (int i = first_resize; i < first_resize + used; i++) begin
      post(i);
      posted++;
    end
    write_ok(R_CMD_TAIL, used);
    wait_record(first_resize + used - 1, "record before the resize");
    write_ok(R_CPL_HEAD, used);
    read_check(R_CMD_HEAD, used);
    read_check(R_CMD_TAIL, used);
    read_check(R_CPL_TAIL, used);
    read_check(R_CPL_HEAD, used);
    read_check(R_STATUS, 32'd0);

    // completion ring
    write_ok(R_CPL_LOG2SIZE, resize_log2 - 1);
    read_check(R_CPL_TAIL, index);
    read_check(R_CPL_HEAD, index);
    write_ok(R_CPL_HEAD, index);
    write_ok(R_CPL_LOG2SIZE, resize_log2);
    read_check(R_CPL_TAIL, index);
    read_check(R_CPL_HEAD, index);

    // command ring
    fetched = fetches;
    written = records;
    write_ok(R_CMD_LOG2SIZE, resize_log2 - 1);
    read_check(R_CMD_HEAD, index);
    read_check(R_CMD_TAIL, index);
    write_ok(R_CMD_TAIL, index);
    write_ok(R_CMD_LOG2SIZE, resize_log2);
    read_check(R_CMD_HEAD, index);
    read_check(R_CMD_TAIL, index);
    wait_cycles(100);
    read_check(R_STATUS, 32'd0);
    check("fetches after the resize", fetches, fetched);
    check("records after the resize", records, written);

    // The next command takes the entry and record slot both indices name. Its
    // record response comes with a write that cuts the completion ring to two
    // entries, so the tail steps first and then keeps its lowest bit.
    post(ncommands - 1);
    posted++;
    write_ok(R_CMD_TAIL, index + 1);
    write_in_record_cycle(R_CPL_LOG2SIZE, 32'h1, "CPL_LOG2SIZE write", together, record_err);
    check_true("CPL_LOG2SIZE response in the record cycle", together && !record_err);
    wait_record(ncommands - 1, "record after the resize");
    wait_cycles(10);
    read_check(R_STATUS, 32'd0);
    read_check(R_CMD_HEAD, index + 1);
    read_check(R_CPL_TAIL, (index + 1) % 2);
    read_check(R_CPL_HEAD, index % 2);
    check("fetches of the resize case", fetches, fetched + 1);
    check("record after the resize in memory", memory[word_index(v_rec_addr(ncommands - 1))] &
          ~(256'hFFFFFFFF << 64), exp_record(ncommands - 1));
  endtask

  string vec_dir;

  initial begin
    if (!$value$plusargs("vec=%s", vec_dir)) vec_dir = "vec";
    $readmemh({vec_dir, "/regs.hex"}, regs_vec);
    $readmemh({vec_dir, "/unmapped.hex"}, unmapped_vec);
    $readmemh({vec_dir, "/sets.hex"}, sets_vec);
    $readmemh({vec_dir, "/primes.hex"}, primes_vec);
    $readmemh({vec_dir, "/consts.hex"}, consts_vec);
    $readmemh({vec_dir, "/config.hex"}, config_vec);
    $readmemh({vec_dir, "/commands.hex"}, cmd_vec);
    $readmemh({vec_dir, "/counts.hex"}, count_vec);
    nregs = int'(count_vec[1]);
    nunmapped = int'(count_vec[2]);
    cmd_base = config_vec[0][63:0];
    cpl_base = config_vec[0][127:64];
    ws_base_cfg = config_vec[0][191:128];
    cmd_log2 = int'(config_vec[0][199:192]);
    cpl_log2 = int'(config_vec[0][207:200]);
    nconsts = int'(config_vec[0][223:208]);
    resize_log2 = int'(config_vec[0][231:224]);
    cmd_size = 1 << cmd_log2;
    ncommands = int'(count_vec[0]);
    nmain = 0;
    while (v_phase(nmain) == PHASE_MAIN) nmain++;
    first_resize = nmain;
    while (first_resize < ncommands && v_phase(first_resize) != PHASE_RESIZE) first_resize++;
    for (int a = 0; a < 8192; a++) const_known[a] = 0;

    bench_quiet = 1;
    wait_cycles(3);
    reset_and_first_access(R_IRQ_ENABLE, 32'h5);
    read_check(R_IRQ_ENABLE, 32'h5);
    write_ok(R_IRQ_ENABLE, 32'h0);
    check_reset_values(16'hFFFF);
    check_access_types();
    load_tables();
    check_write_read_order();
    check_tables();
    ports_check = 1;
    bench_quiet = 0;

    configure_rings();
    run_main();
    check_true("every main command completed", cur == nmain);
    check_true("completion ring filled at least once", full_waits > 0);
    check_true("halts exercised", halts_handled > 0);
    check_true("fatal exercised", fatals_handled > 0);
    check_true("refusal exercised", probes_done > 0);
    check_true("ENABLE clear exercised", disables_done > 0);
    check_true("stray RESUME exercised", strays_done > 0);
    check_true("RESUME or FATAL_CLEAR in the record cycle exercised", same_cycles_done > 0);
    check_true("RESUME with ENABLE clear exercised", resumes_disabled > 0);
    check_true("FATAL_CLEAR with ENABLE clear exercised", clears_disabled > 0);
    check_true("failed rewrite exercised", refatals > 0);
    check_true("failed record after an AXI error exercised", late_fatals > 0);
    check_true("side effect read before the response exercised", side_seen[ORDER_BETWEEN] > 0);
    check_true("side effect read with the response exercised",
               side_seen[ORDER_WITH_RESPONSE] > 0);
    check_err_regs(nmain - 1);
    check_true("crd port exercised", crd_reads > 100);
    check_tables();
    ports_check = 0;
    run_reset_and_after();
    check_interrupts();
    run_resize();

    wait_cycles(5);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
