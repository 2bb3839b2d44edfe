// Command ring of sm_cmd against a model of the host-visible ring rules, with
// the descriptor port, the record port and sm_seq free.
module sm_cmd_ring_prop #(
    parameter AXI_ADDR_W = 40,
    // largest log2 ring size the host programs
    parameter RING_LOG2_MAX = 12,
    // one reachability goal, with a host and ports that never stall, or 0
    parameter COVER_GOAL = 0
) (
    input clk,

    // host
    input  [15:0] s_axil_awaddr,
    input         s_axil_awvalid,
    input  [31:0] s_axil_wdata,
    input         s_axil_wvalid,
    input         s_axil_bready,
    input  [15:0] s_axil_araddr,
    input         s_axil_arvalid,
    input         s_axil_rready,

    // descriptor and record port
    input                   d_rd_ready,
    input                   d_rdata_valid,
    input  [         255:0] d_rdata,
    input                   d_rd_done,
    input                   d_rd_err,
    input                   d_wr_ready,
    input                   d_wr_done,
    input                   d_wr_err,
    input                   dma_err_valid,
    input  [AXI_ADDR_W-1:0] dma_err_addr,
    input  [           1:0] dma_err_resp,
    input                   dma_err_write,

    // sm_seq
    input       cmd_ready,
    input       cpl_valid,
    input [1:0] cpl_status
);

  localparam AW = AXI_ADDR_W;
  localparam HI_W = AW - 32;
  localparam IDX_W = 12;

  // register offsets
  localparam [15:0] REG_CTRL = 16'h0008;
  localparam [15:0] REG_STATUS = 16'h000C;
  localparam [15:0] REG_CMD_BASE_LO = 16'h0040;
  localparam [15:0] REG_CMD_BASE_HI = 16'h0044;
  localparam [15:0] REG_CMD_LOG2SIZE = 16'h0048;
  localparam [15:0] REG_CMD_TAIL = 16'h004C;
  localparam [15:0] REG_CMD_HEAD = 16'h0050;
  localparam [15:0] REG_CPL_BASE_LO = 16'h0060;
  localparam [15:0] REG_CPL_BASE_HI = 16'h0064;
  localparam [15:0] REG_CPL_LOG2SIZE = 16'h0068;
  localparam [15:0] REG_CPL_HEAD = 16'h006C;
  localparam [15:0] REG_CPL_TAIL = 16'h0070;

  localparam [1:0] ST_DONE = 2'd0;
  localparam [1:0] ST_AXI_ERROR = 2'd1;

  reg init_reg = 1'b0;
  reg rst_n_reg = 1'b0;

  always @(posedge clk) begin
    init_reg  <= 1'b1;
    rst_n_reg <= init_reg;
  end

  wire          s_axil_awready;
  wire          s_axil_wready;
  wire [   1:0] s_axil_bresp;
  wire          s_axil_bvalid;
  wire          s_axil_arready;
  wire [  31:0] s_axil_rdata;
  wire [   1:0] s_axil_rresp;
  wire          s_axil_rvalid;
  wire          irq;
  wire          d_rd_valid;
  wire [AW-1:0] d_rd_addr;
  wire          d_wr_valid;
  wire [AW-1:0] d_wr_addr;
  wire [ 255:0] d_wr_data;
  wire          dma_err_clear;
  wire          cmd_valid;
  wire [   7:0] cmd_opcode;
  wire [   2:0] cmd_set;
  wire [AW-1:0] cmd_addr_a;
  wire [AW-1:0] cmd_addr_b;
  wire [AW-1:0] cmd_addr_key;
  wire [AW-1:0] cmd_addr_out;
  wire          cpl_ready;
  wire [  31:0] set_cfg;
  wire [  31:0] set_t;
  wire [  31:0] set_bases;
  wire [  31:0] set_consts;
  wire [AW-1:0] ws_base;
  wire [  31:0] tbla_p;
  wire [  31:0] tbla_mu;
  wire [  31:0] tbla_psi;
  wire [  31:0] tbla_psi_inv;
  wire [  31:0] tbla_n_inv;
  wire [  31:0] tbla_p_inv;
  wire [  31:0] tbla_half_p;
  wire [  31:0] tblb_p;
  wire [  31:0] tblb_mu;
  wire [  31:0] tblb_half_p;
  wire [  31:0] crd_data;

  sm_cmd #(
      .AXI_ADDR_W(AW)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n_reg),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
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
      .cpl_valid     (cpl_valid),
      .cpl_ready     (cpl_ready),
      .cpl_status    (cpl_status),
      .set_sel       (3'd0),
      .set_cfg       (set_cfg),
      .set_t         (set_t),
      .set_bases     (set_bases),
      .set_consts    (set_consts),
      .ws_base       (ws_base),
      .tbla_entry    (5'd0),
      .tbla_p        (tbla_p),
      .tbla_mu       (tbla_mu),
      .tbla_psi      (tbla_psi),
      .tbla_psi_inv  (tbla_psi_inv),
      .tbla_n_inv    (tbla_n_inv),
      .tbla_p_inv    (tbla_p_inv),
      .tbla_half_p   (tbla_half_p),
      .tblb_entry    (5'd0),
      .tblb_p        (tblb_p),
      .tblb_mu       (tblb_mu),
      .tblb_half_p   (tblb_half_p),
      .crd_valid     (1'b0),
      .crd_addr      (13'd0),
      .crd_data      (crd_data)
  );

  function [IDX_W-1:0] f_mask;
    input [3:0] log2size;
    integer b;
    begin
      for (b = 0; b < IDX_W; b = b + 1) begin
        f_mask[b] = log2size > b[3:0];
      end
    end
  endfunction

  // host model: register copies, updated where the spec says writes take effect
  reg              m_enable_reg;
  reg  [      3:0] m_cmd_log2_reg;
  reg  [      3:0] m_cpl_log2_reg;
  reg  [     31:0] m_cmd_base_lo_reg;
  reg  [ HI_W-1:0] m_cmd_base_hi_reg;
  reg  [     31:0] m_cpl_base_lo_reg;
  reg  [ HI_W-1:0] m_cpl_base_hi_reg;
  reg  [IDX_W-1:0] m_tail_reg;
  reg  [IDX_W-1:0] m_head_reg;
  reg  [IDX_W-1:0] m_cpl_head_reg;
  reg  [IDX_W-1:0] m_cpl_tail_reg;
  reg              m_halted_reg;
  reg              m_fatal_reg;

  wire [IDX_W-1:0] cmd_mask = f_mask(m_cmd_log2_reg);
  wire [IDX_W-1:0] cpl_mask = f_mask(m_cpl_log2_reg);
  wire [IDX_W-1:0] head_index = m_head_reg & cmd_mask;
  wire [IDX_W-1:0] tail_index = m_cpl_tail_reg & cpl_mask;
  wire [IDX_W-1:0] pending = (m_tail_reg - m_head_reg) & cmd_mask;
  wire [IDX_W-1:0] records = (m_cpl_tail_reg - m_cpl_head_reg) & cpl_mask;
  wire             active = pending != {IDX_W{1'b0}};
  wire [   AW-1:0] cmd_base = {m_cmd_base_hi_reg, m_cmd_base_lo_reg};
  wire [   AW-1:0] cpl_base = {m_cpl_base_hi_reg, m_cpl_base_lo_reg};

  // the write in flight, applied at its response handshake
  reg  [     15:0] w_addr_reg;
  reg  [     31:0] w_data_reg;
  reg              w_open_reg;
  wire             aw_fire = s_axil_awvalid && s_axil_awready;
  wire             b_fire = s_axil_bvalid && s_axil_bready;
  wire             w_ctrl = b_fire && w_addr_reg == REG_CTRL;
  wire             resume = w_ctrl && w_data_reg[1];
  wire             fatal_clear = w_ctrl && w_data_reg[2] && m_fatal_reg;
  wire [IDX_W-1:0] w_index = w_data_reg[IDX_W-1:0];

  // entry at the model head
  reg              e_fetch_open_reg;
  reg  [      1:0] e_words_reg;
  reg              e_fetched_reg;
  reg              e_fetch_err_reg;
  reg              e_handed_reg;
  reg              e_seq_open_reg;
  reg              e_seq_done_reg;
  reg  [      1:0] e_status_reg;
  reg              e_rec_open_reg;
  reg              e_rewrite_reg;
  reg  [    255:0] e_record_reg;
  reg  [      7:0] e_op_reg;
  reg  [      2:0] e_set_reg;
  reg  [     31:0] e_tag_reg;
  reg  [   AW-1:0] e_addr_a_reg;
  reg  [   AW-1:0] e_addr_b_reg;
  reg  [   AW-1:0] e_addr_key_reg;
  reg  [   AW-1:0] e_addr_out_reg;

  wire             fetch_fire = d_rd_valid && d_rd_ready;
  wire             cmd_fire = cmd_valid && cmd_ready;
  wire             cpl_fire = cpl_valid && cpl_ready;
  wire             rec_fire = d_wr_valid && d_wr_ready;
  wire             rec_back = d_wr_done && e_rec_open_reg;
  wire             rec_ok = rec_back && !d_wr_err;
  wire             rec_fail = rec_back && d_wr_err;
  wire [      1:0] expect_status = e_fetch_err_reg ? ST_AXI_ERROR : e_status_reg;
  wire [     31:0] expect_tag = e_fetch_err_reg ? 32'd0 : e_tag_reg;
  wire             halt = rec_ok && expect_status != ST_DONE;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      m_enable_reg      <= 1'b0;
      m_cmd_log2_reg    <= 4'd0;
      m_cpl_log2_reg    <= 4'd0;
      m_cmd_base_lo_reg <= 32'd0;
      m_cmd_base_hi_reg <= {HI_W{1'b0}};
      m_cpl_base_lo_reg <= 32'd0;
      m_cpl_base_hi_reg <= {HI_W{1'b0}};
      m_tail_reg        <= {IDX_W{1'b0}};
      m_head_reg        <= {IDX_W{1'b0}};
      m_cpl_head_reg    <= {IDX_W{1'b0}};
      m_cpl_tail_reg    <= {IDX_W{1'b0}};
      m_halted_reg      <= 1'b0;
      m_fatal_reg       <= 1'b0;
      w_open_reg        <= 1'b0;
    end else begin
      if (aw_fire) begin
        w_open_reg <= 1'b1;
      end else if (b_fire) begin
        w_open_reg <= 1'b0;
      end

      if (b_fire) begin
        case (w_addr_reg)
          REG_CTRL:         m_enable_reg <= w_data_reg[0];
          REG_CMD_BASE_LO:  m_cmd_base_lo_reg <= w_data_reg;
          REG_CMD_BASE_HI:  m_cmd_base_hi_reg <= w_data_reg[HI_W-1:0];
          REG_CMD_LOG2SIZE: m_cmd_log2_reg <= w_data_reg[3:0];
          REG_CMD_TAIL:     m_tail_reg <= w_index & cmd_mask;
          REG_CPL_BASE_LO:  m_cpl_base_lo_reg <= w_data_reg;
          REG_CPL_BASE_HI:  m_cpl_base_hi_reg <= w_data_reg[HI_W-1:0];
          REG_CPL_LOG2SIZE: m_cpl_log2_reg <= w_data_reg[3:0];
          REG_CPL_HEAD:     m_cpl_head_reg <= w_index & cpl_mask;
          default:          ;
        endcase
      end

      if (rec_ok) begin
        m_head_reg     <= (head_index + 1'b1) & cmd_mask;
        m_cpl_tail_reg <= (tail_index + 1'b1) & cpl_mask;
      end

      // a halt in the same cycle as RESUME wins
      if (halt) begin
        m_halted_reg <= 1'b1;
      end else if (resume) begin
        m_halted_reg <= 1'b0;
      end

      if (rec_fail) begin
        m_fatal_reg <= 1'b1;
      end else if (fatal_clear) begin
        m_fatal_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      w_addr_reg <= s_axil_awaddr;
      w_data_reg <= s_axil_wdata;
    end
  end

  // entry bookkeeping
  always @(posedge clk) begin
    if (!rst_n_reg || rec_ok) begin
      e_fetch_open_reg <= 1'b0;
      e_words_reg      <= 2'd0;
      e_fetched_reg    <= 1'b0;
      e_fetch_err_reg  <= 1'b0;
      e_handed_reg     <= 1'b0;
      e_seq_open_reg   <= 1'b0;
      e_seq_done_reg   <= 1'b0;
      e_rec_open_reg   <= 1'b0;
      e_rewrite_reg    <= 1'b0;
    end else begin
      if (fetch_fire) begin
        e_fetch_open_reg <= 1'b1;
      end
      if (d_rdata_valid && e_fetch_open_reg) begin
        e_words_reg <= e_words_reg + 1'b1;
      end
      if (d_rd_done && e_fetch_open_reg) begin
        e_fetch_open_reg <= 1'b0;
        e_fetched_reg    <= 1'b1;
        e_fetch_err_reg  <= d_rd_err;
      end
      if (cmd_fire) begin
        e_handed_reg   <= 1'b1;
        e_seq_open_reg <= 1'b1;
      end
      if (cpl_fire) begin
        e_seq_open_reg <= 1'b0;
        e_seq_done_reg <= 1'b1;
      end
      if (rec_fire) begin
        e_rec_open_reg <= 1'b1;
      end
      if (rec_fail) begin
        e_rec_open_reg <= 1'b0;
        e_rewrite_reg  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (d_rdata_valid && e_fetch_open_reg && e_words_reg == 2'd0) begin
      e_op_reg       <= d_rdata[7:0];
      e_set_reg      <= d_rdata[10:8];
      e_tag_reg      <= d_rdata[63:32];
      e_addr_a_reg   <= d_rdata[64+:AW];
      e_addr_b_reg   <= d_rdata[128+:AW];
      e_addr_key_reg <= d_rdata[192+:AW];
    end
    if (d_rdata_valid && e_fetch_open_reg && e_words_reg == 2'd1) begin
      e_addr_out_reg <= d_rdata[0+:AW];
    end
    if (cpl_fire) begin
      e_status_reg <= cpl_status;
    end
    if (rec_fire) begin
      e_record_reg <= d_wr_data;
    end
  end

  // host rules
  // One write at a time to the ring registers, AXI valid held with its
  // payload. Ring size and bases change only while the ring is idle, the
  // tail only adds entries and the completion head only frees written
  // records.
  reg aw_wait_reg = 1'b0;
  reg [15:0] aw_wait_addr_reg;
  reg [31:0] aw_wait_data_reg;
  reg cpl_wait_reg = 1'b0;
  reg [1:0] cpl_wait_status_reg;

  always @(posedge clk) begin
    aw_wait_reg         <= s_axil_awvalid && !s_axil_awready;
    aw_wait_addr_reg    <= s_axil_awaddr;
    aw_wait_data_reg    <= s_axil_wdata;
    cpl_wait_reg        <= cpl_valid && !cpl_ready;
    cpl_wait_status_reg <= cpl_status;
  end

  wire [IDX_W-1:0] new_tail = s_axil_wdata[IDX_W-1:0] & cmd_mask;
  wire [IDX_W-1:0] new_cpl_head = s_axil_wdata[IDX_W-1:0] & cpl_mask;
  wire ring_setup = s_axil_awaddr == REG_CMD_BASE_LO || s_axil_awaddr == REG_CMD_BASE_HI ||
                    s_axil_awaddr == REG_CMD_LOG2SIZE || s_axil_awaddr == REG_CPL_BASE_LO ||
                    s_axil_awaddr == REG_CPL_BASE_HI || s_axil_awaddr == REG_CPL_LOG2SIZE;

  always @(*) begin
    assume (s_axil_awvalid == s_axil_wvalid);
    assume (!s_axil_awvalid || !w_open_reg);
    if (rst_n_reg && aw_wait_reg) begin
      assume (s_axil_awvalid);
      assume (s_axil_awaddr == aw_wait_addr_reg);
      assume (s_axil_wdata == aw_wait_data_reg);
    end
    if (s_axil_awvalid) begin
      assume (s_axil_awaddr == REG_CTRL || s_axil_awaddr == REG_CMD_TAIL ||
              s_axil_awaddr == REG_CPL_HEAD || ring_setup);
      if (ring_setup) begin
        assume (!active && !m_halted_reg && !m_fatal_reg);
        assume (records == {IDX_W{1'b0}});
      end
      // bases aligned to the largest ring, so the entry offset never carries
      if (s_axil_awaddr == REG_CMD_BASE_LO) begin
        assume (s_axil_wdata[RING_LOG2_MAX+5:0] == {(RING_LOG2_MAX + 6) {1'b0}});
      end
      if (s_axil_awaddr == REG_CPL_BASE_LO) begin
        assume (s_axil_wdata[RING_LOG2_MAX+4:0] == {(RING_LOG2_MAX + 5) {1'b0}});
      end
      if (s_axil_awaddr == REG_CMD_LOG2SIZE) begin
        assume (s_axil_wdata[3:0] <= RING_LOG2_MAX[3:0]);
      end
      if (s_axil_awaddr == REG_CPL_LOG2SIZE) begin
        assume (s_axil_wdata[3:0] >= 4'd1 && s_axil_wdata[3:0] <= RING_LOG2_MAX[3:0]);
      end
    end
    // the pending count seen at the response may only grow
    if (b_fire && w_addr_reg == REG_CMD_TAIL) begin
      assume (((w_index - m_head_reg) & cmd_mask) >= pending);
    end
    if (b_fire && w_addr_reg == REG_CPL_HEAD) begin
      assume (((w_index - m_cpl_head_reg) & cpl_mask) <= records);
    end
    assume (!s_axil_arvalid || s_axil_araddr == REG_STATUS ||
            s_axil_araddr == REG_CMD_HEAD || s_axil_araddr == REG_CPL_TAIL);
  end

  // descriptor port: two words, then done. Record port: one done per request.
  // sm_seq: one completion per command, held until taken.
  always @(*) begin
    if (rst_n_reg) begin
      if (d_rdata_valid) begin
        assume (e_fetch_open_reg && e_words_reg < 2'd2);
      end
      if (d_rd_done) begin
        assume (e_fetch_open_reg && !d_rdata_valid && (e_words_reg == 2'd2 || d_rd_err));
      end
      if (d_wr_done) begin
        assume (e_rec_open_reg);
      end
      if (cpl_valid) begin
        assume (e_seq_open_reg);
      end
      if (cpl_wait_reg) begin
        assume (cpl_valid && cpl_status == cpl_wait_status_reg);
      end
    end
  end

  // register reads, sampled in the cycle after the address handshake
  reg        r_decode_reg;
  reg [15:0] r_addr_reg;
  reg [31:0] r_expect_reg;
  reg [31:0] r_mask_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      r_decode_reg <= 1'b0;
    end else begin
      r_decode_reg <= s_axil_arvalid && s_axil_arready;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      r_addr_reg <= s_axil_araddr;
    end
    if (r_decode_reg) begin
      r_mask_reg <= 32'hFFFF_FFFF;
      case (r_addr_reg)
        REG_STATUS: begin
          r_expect_reg <= {28'd0, m_fatal_reg, m_halted_reg, 1'b0, active};
          r_mask_reg   <= 32'hFFFF_FFFD;
        end
        REG_CMD_HEAD: r_expect_reg <= {20'd0, head_index};
        default: r_expect_reg <= {20'd0, tail_index};
      endcase
    end
  end

  // enable two cycles before the fetch request, when the engine decided to start
  reg enable_d1_reg;
  reg enable_d2_reg;
  reg fetch_wait_reg;

  always @(posedge clk) begin
    enable_d1_reg  <= m_enable_reg;
    enable_d2_reg  <= enable_d1_reg;
    fetch_wait_reg <= rst_n_reg && d_rd_valid;
  end

  always @(*) begin
    if (rst_n_reg) begin
      // register writes of the ring are never refused
      if (b_fire) begin
        assert (s_axil_bresp == 2'b00);
      end

      // the entry at the head is fetched once, from its ring address
      if (d_rd_valid && !fetch_wait_reg) begin
        assert (enable_d2_reg);
      end
      if (d_rd_valid) begin
        assert (active && !m_halted_reg && !m_fatal_reg);
        assert (!e_fetched_reg && !e_fetch_open_reg);
        assert (d_rd_addr == cmd_base + {{(AW - IDX_W - 6) {1'b0}}, head_index, 6'd0});
      end

      // handed to sm_seq once, as fetched
      if (cmd_valid) begin
        assert (e_fetched_reg && !e_fetch_err_reg && !e_handed_reg);
        assert (cmd_opcode == e_op_reg && cmd_set == e_set_reg);
        assert (cmd_addr_a == e_addr_a_reg && cmd_addr_b == e_addr_b_reg);
        assert (cmd_addr_key == e_addr_key_reg && cmd_addr_out == e_addr_out_reg);
      end
      if (cpl_ready) begin
        assert (e_handed_reg && !e_seq_done_reg);
      end

      // one record per entry, at the completion tail, after its command
      if (d_wr_valid) begin
        assert (e_fetched_reg && (e_fetch_err_reg || e_seq_done_reg));
        assert (!e_rec_open_reg && !m_fatal_reg);
        assert (records < cpl_mask);
        assert (d_wr_addr == cpl_base + {{(AW - IDX_W - 5) {1'b0}}, tail_index, 5'd0});
        assert (d_wr_data[31:0] == expect_tag);
        assert (d_wr_data[32+:16] == {4'd0, head_index});
        assert (d_wr_data[48+:8] == {6'd0, expect_status});
        if (e_rewrite_reg) begin
          assert (d_wr_data == e_record_reg);
        end
      end

      // what the host reads back
      if (s_axil_rvalid && s_axil_rready) begin
        assert (((s_axil_rdata ^ r_expect_reg) & r_mask_reg) == 32'd0);
      end
    end
  end

  // Invariants tying the model to the engine state, so that induction only
  // starts from states the model can explain. They are proven like the rest.
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_CLEAR = 4'd1;
  localparam [3:0] S_FETCH = 4'd2;
  localparam [3:0] S_FETCH_WAIT = 4'd3;
  localparam [3:0] S_CMD = 4'd4;
  localparam [3:0] S_EXEC = 4'd5;
  localparam [3:0] S_ROOM = 4'd6;
  localparam [3:0] S_WRITE = 4'd7;
  localparam [3:0] S_WRITE_WAIT = 4'd8;
  localparam [3:0] S_FATAL = 4'd9;

  wire [3:0] ring_state = u_dut.u_ring.state_reg;
  wire entry_clear = !e_fetch_open_reg && !e_fetched_reg && !e_handed_reg && !e_seq_done_reg &&
                     !e_rec_open_reg && !e_rewrite_reg;
  wire status_ready = e_fetched_reg && (e_fetch_err_reg || e_seq_done_reg) && !e_seq_open_reg;

  always @(*) begin
    if (rst_n_reg && COVER_GOAL == 0) begin
      // registers
      assert (m_enable_reg == u_dut.enable_reg);
      assert (m_cmd_log2_reg == u_dut.cmd_log2size_reg);
      assert (m_cpl_log2_reg == u_dut.cpl_log2size_reg);
      assert (m_cmd_base_lo_reg == u_dut.cmd_base_lo_reg);
      assert (m_cmd_base_hi_reg == u_dut.cmd_base_hi_reg);
      assert (m_cpl_base_lo_reg == u_dut.cpl_base_lo_reg);
      assert (m_cpl_base_hi_reg == u_dut.cpl_base_hi_reg);
      assert (m_tail_reg == u_dut.cmd_tail_reg);
      assert (m_cpl_head_reg == u_dut.cpl_head_reg);
      assert (m_head_reg == u_dut.u_ring.cmd_head_reg);
      assert (m_cpl_tail_reg == u_dut.u_ring.cpl_tail_reg);
      assert (m_halted_reg == u_dut.u_ring.halted_reg);
      assert (m_fatal_reg == u_dut.u_ring.fatal_reg);
      assert (!m_halted_reg || u_dut.u_ring.state_reg == 4'd0);
      assert (m_cmd_log2_reg <= RING_LOG2_MAX[3:0] && m_cpl_log2_reg <= RING_LOG2_MAX[3:0]);

      // register slave
      assert (w_open_reg == (u_dut.wr_state_reg != 2'd0));
      assert (u_dut.wr_state_reg != 2'd2);
      if (w_open_reg) begin
        assert (w_addr_reg == {u_dut.wr_addr_reg, 2'b00});
        assert (w_data_reg == u_dut.wr_data_reg);
        assert (w_addr_reg == REG_CTRL || w_addr_reg == REG_CMD_TAIL ||
                w_addr_reg == REG_CPL_HEAD || w_addr_reg == REG_CMD_BASE_LO ||
                w_addr_reg == REG_CMD_BASE_HI || w_addr_reg == REG_CMD_LOG2SIZE ||
                w_addr_reg == REG_CPL_BASE_LO || w_addr_reg == REG_CPL_BASE_HI ||
                w_addr_reg == REG_CPL_LOG2SIZE);
      end
      if (u_dut.wr_state_reg == 2'd3) begin
        assert (!u_dut.wr_refused_reg);
      end
      if (w_open_reg && (w_addr_reg == REG_CMD_BASE_LO || w_addr_reg == REG_CMD_BASE_HI ||
                         w_addr_reg == REG_CMD_LOG2SIZE || w_addr_reg == REG_CPL_BASE_LO ||
                         w_addr_reg == REG_CPL_BASE_HI || w_addr_reg == REG_CPL_LOG2SIZE)) begin
        assert (!active && !m_halted_reg && !m_fatal_reg && records == {IDX_W{1'b0}});
        assert (ring_state == S_IDLE);
      end
      if (w_open_reg && w_addr_reg == REG_CMD_BASE_LO) begin
        assert (w_data_reg[RING_LOG2_MAX+5:0] == {(RING_LOG2_MAX + 6) {1'b0}});
      end
      if (w_open_reg && w_addr_reg == REG_CPL_BASE_LO) begin
        assert (w_data_reg[RING_LOG2_MAX+4:0] == {(RING_LOG2_MAX + 5) {1'b0}});
      end
      if (w_open_reg && w_addr_reg == REG_CMD_LOG2SIZE) begin
        assert (w_data_reg[3:0] <= RING_LOG2_MAX[3:0]);
      end
      if (w_open_reg && w_addr_reg == REG_CPL_LOG2SIZE) begin
        assert (w_data_reg[3:0] >= 4'd1 && w_data_reg[3:0] <= RING_LOG2_MAX[3:0]);
      end
      assert (m_cmd_base_lo_reg[RING_LOG2_MAX+5:0] == {(RING_LOG2_MAX + 6) {1'b0}});
      assert (m_cpl_base_lo_reg[RING_LOG2_MAX+4:0] == {(RING_LOG2_MAX + 5) {1'b0}});
      assert (r_decode_reg == (u_dut.rd_state_reg == 3'd1));
      assert (u_dut.rd_state_reg != 3'd2 && u_dut.rd_state_reg != 3'd3);
      if (u_dut.rd_state_reg != 3'd0) begin
        assert (r_addr_reg == {u_dut.rd_addr_reg, 2'b00});
        assert (r_addr_reg == REG_STATUS || r_addr_reg == REG_CMD_HEAD ||
                r_addr_reg == REG_CPL_TAIL);
      end
      if (u_dut.rd_state_reg == 3'd4) begin
        assert (((u_dut.rd_data_reg ^ r_expect_reg) & r_mask_reg) == 32'd0);
        assert (!u_dut.rd_slverr_reg);
      end

      // ring engine against the entry at the model head
      assert (ring_state <= S_FATAL);
      if (ring_state != S_IDLE) begin
        assert (active);
        assert (u_dut.u_ring.index_reg == head_index);
      end
      assert (m_fatal_reg == (ring_state == S_FATAL));
      assert (u_dut.u_ring.retry_reg == e_rewrite_reg || ring_state == S_IDLE ||
              ring_state == S_CLEAR);
      assert (!e_seq_open_reg || e_handed_reg);
      assert (!e_seq_done_reg || e_handed_reg);
      assert (!e_handed_reg || (e_fetched_reg && !e_fetch_err_reg));
      assert (!e_fetch_open_reg || !e_fetched_reg);
      assert (e_words_reg <= 2'd2);
      assert (!e_fetched_reg || e_fetch_err_reg || e_words_reg == 2'd2);
      assert (!e_rewrite_reg || status_ready);
      case (ring_state)
        S_IDLE: begin
          assert (entry_clear && !e_seq_open_reg && e_words_reg == 2'd0);
        end
        S_CLEAR, S_FETCH: begin
          assert (entry_clear && !e_seq_open_reg && e_words_reg == 2'd0);
          assert (ring_state == S_CLEAR || !u_dut.u_ring.word_reg);
          assert (u_dut.u_ring.rd_addr_reg == cmd_base +
                  {{(AW - IDX_W - 6) {1'b0}}, head_index, 6'd0});
        end
        S_FETCH_WAIT: begin
          assert (e_fetch_open_reg && !e_handed_reg && !e_seq_open_reg && !e_rec_open_reg &&
                  !e_rewrite_reg);
          assert (u_dut.u_ring.word_reg == (e_words_reg != 2'd0));
        end
        S_CMD: begin
          assert (e_fetched_reg && !e_fetch_err_reg && !e_handed_reg && !e_seq_open_reg);
          assert (!e_rec_open_reg && !e_rewrite_reg && e_words_reg == 2'd2);
        end
        S_EXEC: begin
          assert (e_handed_reg && e_seq_open_reg && !e_seq_done_reg && !e_rec_open_reg);
          assert (!e_rewrite_reg);
        end
        S_ROOM, S_WRITE: begin
          assert (status_ready && !e_rec_open_reg);
        end
        S_WRITE_WAIT: begin
          assert (status_ready && e_rec_open_reg);
        end
        default: begin
          assert (status_ready && !e_rec_open_reg && e_rewrite_reg);
        end
      endcase
      if (ring_state == S_CLEAR) begin
        assert (enable_d1_reg);
      end
      if (ring_state == S_FETCH && !fetch_wait_reg) begin
        assert (enable_d2_reg);
      end
      if (fetch_wait_reg) begin
        assert (ring_state == S_FETCH || ring_state == S_FETCH_WAIT);
      end

      // descriptor, status and record copies
      if (e_words_reg != 2'd0) begin
        assert (u_dut.u_ring.op_reg == e_op_reg && u_dut.u_ring.set_reg == e_set_reg);
        assert (u_dut.u_ring.tag_reg == e_tag_reg);
        assert (u_dut.u_ring.addr_a_reg == e_addr_a_reg);
        assert (u_dut.u_ring.addr_b_reg == e_addr_b_reg);
        assert (u_dut.u_ring.addr_key_reg == e_addr_key_reg);
      end
      if (e_words_reg == 2'd2) begin
        assert (u_dut.u_ring.addr_out_reg == e_addr_out_reg);
      end
      if (e_fetched_reg) begin
        assert (u_dut.u_ring.desc_err_reg == e_fetch_err_reg);
      end
      if (status_ready) begin
        assert (u_dut.u_ring.status_reg == expect_status);
      end
      if (e_rec_open_reg || e_rewrite_reg) begin
        assert (d_wr_data == e_record_reg);
        assert (u_dut.u_ring.wr_addr_reg == cpl_base +
                {{(AW - IDX_W - 5) {1'b0}}, tail_index, 5'd0});
      end
      if (ring_state == S_WRITE || ring_state == S_WRITE_WAIT) begin
        assert (records < cpl_mask);
        assert (u_dut.u_ring.wr_addr_reg == cpl_base +
                {{(AW - IDX_W - 5) {1'b0}}, tail_index, 5'd0});
      end
    end
  end

  // Cover goals run with a quiet host and ports that never stall, because
  // smtbmc needs minutes per step past 30 cycles of the free environment.
  always @(*) begin
    if (COVER_GOAL != 0) begin
      assume (!s_axil_arvalid && s_axil_bready);
      assume (d_rd_ready && d_wr_ready);
    end
  end

  // reachability of resume, fatal rewrite, ring wrap and a failed fetch
  reg seen_halt_reg;
  reg seen_resume_reg;
  reg seen_fatal_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      seen_halt_reg   <= 1'b0;
      seen_resume_reg <= 1'b0;
      seen_fatal_reg  <= 1'b0;
    end else begin
      if (halt) seen_halt_reg <= 1'b1;
      if (resume && m_halted_reg && seen_halt_reg) seen_resume_reg <= 1'b1;
      if (rec_fail) seen_fatal_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n_reg) begin
      if (COVER_GOAL == 1) cover (seen_resume_reg && cmd_fire);
      if (COVER_GOAL == 2) cover (seen_fatal_reg && rec_ok && e_handed_reg);
      if (COVER_GOAL == 3) cover (rec_ok && head_index == cmd_mask && head_index != {IDX_W{1'b0}});
      if (COVER_GOAL == 4) begin
        cover (rec_ok && d_wr_data[48+:8] == {6'd0, ST_AXI_ERROR} && e_fetch_err_reg);
      end
    end
  end

endmodule
