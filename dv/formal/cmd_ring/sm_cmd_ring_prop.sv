// Command ring of sm_cmd against a model of the host-visible ring rules, with
// the descriptor port, the record port and sm_seq free.
module sm_cmd_ring_prop #(
    parameter AXI_ADDR_W = 40,
    // largest log2 ring size the host programs
    parameter RING_LOG2_MAX = 12,
    // one reachability goal, with a host and ports that never stall, or 0
    parameter COVER_GOAL = 0,
    // 1 bounds the response times of sm_dma and sm_seq for the progress proof
    parameter RESPONSE_BOUNDS = 0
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
  localparam IDX_W = 12;

  `include "cmd/sm_cmd_ring_regs.vh"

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

  sm_cmd_ring_model_chk #(
      .AXI_ADDR_W(AW)
  ) u_model (
      .rst_n        (rst_n_reg),
      .s_axil_awaddr(s_axil_awaddr[15:2]),
      .s_axil_araddr(s_axil_araddr[15:2]),
      .*
  );

  wire [IDX_W-1:0] cmd_mask = u_model.cmd_mask;
  wire [IDX_W-1:0] cpl_mask = u_model.cpl_mask;
  wire [IDX_W-1:0] head_index = u_model.head_index;
  wire [IDX_W-1:0] records = u_model.records;
  wire ring_idle = !u_model.active && !u_model.m_halted_reg && !u_model.m_fatal_reg &&
                   records == {IDX_W{1'b0}};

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

  wire [IDX_W-1:0] w_index = u_model.w_index;
  wire ring_setup = s_axil_awaddr == REG_CMD_BASE_LO || s_axil_awaddr == REG_CMD_BASE_HI ||
                    s_axil_awaddr == REG_CMD_LOG2SIZE || s_axil_awaddr == REG_CPL_BASE_LO ||
                    s_axil_awaddr == REG_CPL_BASE_HI || s_axil_awaddr == REG_CPL_LOG2SIZE;

  always @(*) begin
    assume (s_axil_awvalid == s_axil_wvalid);
    assume (!s_axil_awvalid || !u_model.w_open_reg);
    if (rst_n_reg && aw_wait_reg) begin
      assume (s_axil_awvalid);
      assume (s_axil_awaddr == aw_wait_addr_reg);
      assume (s_axil_wdata == aw_wait_data_reg);
    end
    if (s_axil_awvalid) begin
      assume (s_axil_awaddr == REG_CTRL || s_axil_awaddr == REG_CMD_TAIL ||
              s_axil_awaddr == REG_CPL_HEAD || ring_setup);
      if (ring_setup) begin
        assume (ring_idle);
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
    if (u_model.b_fire && u_model.w_addr_reg == REG_CMD_TAIL) begin
      assume (((w_index - u_model.m_head_reg) & cmd_mask) >= u_model.pending);
    end
    if (u_model.b_fire && u_model.w_addr_reg == REG_CPL_HEAD) begin
      assume (((w_index - u_model.m_cpl_head_reg) & cpl_mask) <= records);
    end
    assume (!s_axil_arvalid || s_axil_araddr == REG_STATUS ||
            s_axil_araddr == REG_CMD_HEAD || s_axil_araddr == REG_CPL_TAIL);
  end

  // descriptor port: two words, then done. Record port: one done per request.
  // sm_seq: one completion per command, held until taken.
  always @(*) begin
    if (rst_n_reg) begin
      if (d_rdata_valid) begin
        assume (u_model.e_fetch_open_reg && u_model.e_words_reg < 2'd2);
      end
      if (d_rd_done) begin
        assume (u_model.e_fetch_open_reg && !d_rdata_valid &&
                (u_model.e_words_reg == 2'd2 || d_rd_err));
      end
      if (d_wr_done) begin
        assume (u_model.e_rec_open_reg);
      end
      if (cpl_valid) begin
        assume (u_model.e_seq_open_reg);
      end
      if (cpl_wait_reg) begin
        assume (cpl_valid && cpl_status == cpl_wait_status_reg);
      end
    end
  end

  // a_record_after_status and a_index_after_record look back two and one cycles
  reg status_d1_reg;
  reg status_d2_reg;
  reg record_ok_d1_reg;

  // the checker's properties, on the same handshakes
  always @(*) begin
    if (rst_n_reg) begin
      // register writes of the ring are never refused
      if (u_model.b_fire) begin
        a_ring_write_taken : assert (s_axil_bresp == 2'b00);
      end

      // the entry at the head is fetched once, from its ring address
      if (d_rd_valid) begin
        a_fetch_enabled : assert (u_model.fetch_enabled);
        a_fetch_pending : assert (u_model.fetch_pending);
        a_fetch_once : assert (u_model.fetch_first);
        a_fetch_addr : assert (u_model.fetch_at_head);
      end

      // handed to sm_seq once, as fetched
      if (cmd_valid) begin
        a_hand_once : assert (u_model.hand_first);
        a_hand_fields : assert (u_model.hand_as_fetched);
      end
      if (cpl_ready) begin
        a_status_taken_once : assert (u_model.status_first);
      end

      // one record per entry, at the completion tail, after its command
      if (d_wr_valid) begin
        a_record_after_command : assert (u_model.record_after_command);
        a_record_room : assert (u_model.record_room);
        a_record_addr : assert (u_model.record_at_tail);
        a_record_fields : assert (u_model.record_as_expected);
        if (u_model.e_rewrite_reg) begin
          a_record_rewrite : assert (u_model.record_as_before);
        end
      end

      // what the host reads back
      if (s_axil_rvalid && s_axil_rready) begin
        a_read_back : assert (u_model.read_as_expected);
      end

      // progress, counted in the engine's own cycles
      a_progress : assert (u_model.progress_in_bound);
      if (status_d2_reg) begin
        a_record_after_status : assert (d_wr_valid);
      end
      if (record_ok_d1_reg) begin
        a_index_after_record :
        assert (u_dut.cmd_head == head_index && u_dut.cpl_tail == u_model.tail_index);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      status_d1_reg    <= 1'b0;
      status_d2_reg    <= 1'b0;
      record_ok_d1_reg <= 1'b0;
    end else begin
      status_d1_reg    <= u_model.cpl_fire && u_model.record_room;
      status_d2_reg    <= status_d1_reg;
      record_ok_d1_reg <= u_model.rec_ok;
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
  wire [3:0] own_cycles = u_model.own_cycles_reg;
  // The states from S_IDLE to S_WRITE_WAIT are numbered in the order an entry
  // passes them, one own cycle each, so the count is at most the state number.
  // A case table here would become a ROM, whose contents induction leaves free.
  wire [3:0] own_cycles_max = ring_state == S_FATAL ? 4'd0 : ring_state;
  wire entry_clear = !u_model.e_fetch_open_reg && !u_model.e_fetched_reg &&
                     !u_model.e_handed_reg && !u_model.e_seq_done_reg &&
                     !u_model.e_rec_open_reg && !u_model.e_rewrite_reg;
  wire status_ready = u_model.e_fetched_reg &&
                      (u_model.e_fetch_err_reg || u_model.e_seq_done_reg) && !u_model.e_seq_open_reg;

  always @(*) begin
    if (rst_n_reg && COVER_GOAL == 0) begin
      // registers
      assert (u_model.m_enable_reg == u_dut.enable_reg);
      assert (u_model.m_cmd_log2_reg == u_dut.cmd_log2size_reg);
      assert (u_model.m_cpl_log2_reg == u_dut.cpl_log2size_reg);
      assert (u_model.m_cmd_base_lo_reg == u_dut.cmd_base_lo_reg);
      assert (u_model.m_cmd_base_hi_reg == u_dut.cmd_base_hi_reg);
      assert (u_model.m_cpl_base_lo_reg == u_dut.cpl_base_lo_reg);
      assert (u_model.m_cpl_base_hi_reg == u_dut.cpl_base_hi_reg);
      assert (u_model.m_tail_reg == u_dut.cmd_tail_reg);
      assert (u_model.m_cpl_head_reg == u_dut.cpl_head_reg);
      assert (u_model.m_head_reg == u_dut.u_ring.cmd_head_reg);
      assert (u_model.m_cpl_tail_reg == u_dut.u_ring.cpl_tail_reg);
      assert (u_model.m_halted_reg == u_dut.u_ring.halted_reg);
      assert (u_model.m_fatal_reg == u_dut.u_ring.fatal_reg);
      assert (!u_model.m_halted_reg || u_dut.u_ring.state_reg == 4'd0);
      assert (u_model.m_cmd_log2_reg <= RING_LOG2_MAX[3:0]);
      assert (u_model.m_cpl_log2_reg <= RING_LOG2_MAX[3:0]);
      assert (((u_model.m_tail_reg | u_model.m_head_reg) & ~cmd_mask) == {IDX_W{1'b0}});
      assert (((u_model.m_cpl_tail_reg | u_model.m_cpl_head_reg) & ~cpl_mask) == {IDX_W{1'b0}});

      // register slave
      assert (u_model.w_open_reg == (u_dut.wr_state_reg != 2'd0));
      assert (u_dut.wr_state_reg != 2'd2);
      if (u_model.w_open_reg) begin
        assert (u_model.w_addr_reg == {u_dut.wr_addr_reg, 2'b00});
        assert (u_model.w_data_reg == u_dut.wr_data_reg);
        assert (u_model.ring_write);
      end
      if (u_dut.wr_state_reg == 2'd3) begin
        assert (!u_dut.wr_refused_reg);
      end
      if (u_model.w_open_reg && u_model.setup_write) begin
        assert (ring_idle);
        assert (ring_state == S_IDLE);
      end
      if (u_model.w_open_reg && u_model.w_addr_reg == REG_CMD_BASE_LO) begin
        assert (u_model.w_data_reg[RING_LOG2_MAX+5:0] == {(RING_LOG2_MAX + 6) {1'b0}});
      end
      if (u_model.w_open_reg && u_model.w_addr_reg == REG_CPL_BASE_LO) begin
        assert (u_model.w_data_reg[RING_LOG2_MAX+4:0] == {(RING_LOG2_MAX + 5) {1'b0}});
      end
      if (u_model.w_open_reg && u_model.w_addr_reg == REG_CMD_LOG2SIZE) begin
        assert (u_model.w_data_reg[3:0] <= RING_LOG2_MAX[3:0]);
      end
      if (u_model.w_open_reg && u_model.w_addr_reg == REG_CPL_LOG2SIZE) begin
        assert (u_model.w_data_reg[3:0] >= 4'd1 && u_model.w_data_reg[3:0] <= RING_LOG2_MAX[3:0]);
      end
      assert (u_model.m_cmd_base_lo_reg[RING_LOG2_MAX+5:0] == {(RING_LOG2_MAX + 6) {1'b0}});
      assert (u_model.m_cpl_base_lo_reg[RING_LOG2_MAX+4:0] == {(RING_LOG2_MAX + 5) {1'b0}});
      assert (u_model.r_decode_reg == (u_dut.rd_state_reg == 3'd1));
      assert (u_dut.rd_state_reg != 3'd2 && u_dut.rd_state_reg != 3'd3);
      if (u_dut.rd_state_reg != 3'd0) begin
        assert (u_model.r_addr_reg == {u_dut.rd_addr_reg, 2'b00});
        assert (u_model.read_known);
      end
      if (u_dut.rd_state_reg == 3'd4) begin
        assert (((u_dut.rd_data_reg ^ u_model.r_expect_reg) & u_model.r_mask_reg) == 32'd0);
        assert (!u_dut.rd_slverr_reg);
      end

      // ring engine against the entry at the model head
      assert (ring_state <= S_FATAL);
      if (ring_state != S_IDLE) begin
        assert (u_model.active);
        assert (u_dut.u_ring.index_reg == head_index);
      end
      assert (u_model.m_fatal_reg == (ring_state == S_FATAL));
      assert (u_dut.u_ring.retry_reg == u_model.e_rewrite_reg || ring_state == S_IDLE ||
              ring_state == S_CLEAR);
      assert (!u_model.e_seq_open_reg || u_model.e_handed_reg);
      assert (!u_model.e_seq_done_reg || u_model.e_handed_reg);
      assert (!u_model.e_handed_reg || (u_model.e_fetched_reg && !u_model.e_fetch_err_reg));
      assert (!u_model.e_fetch_open_reg || !u_model.e_fetched_reg);
      assert (u_model.e_words_reg <= 2'd2);
      assert (!u_model.e_fetched_reg || u_model.e_fetch_err_reg || u_model.e_words_reg == 2'd2);
      assert (!u_model.e_rewrite_reg || status_ready);
      case (ring_state)
        S_IDLE: begin
          assert (entry_clear && !u_model.e_seq_open_reg && u_model.e_words_reg == 2'd0);
        end
        S_CLEAR, S_FETCH: begin
          assert (entry_clear && !u_model.e_seq_open_reg && u_model.e_words_reg == 2'd0);
          assert (ring_state == S_CLEAR || !u_dut.u_ring.word_reg);
          assert (u_dut.u_ring.rd_addr_reg == u_model.fetch_addr);
        end
        S_FETCH_WAIT: begin
          assert (u_model.e_fetch_open_reg && !u_model.e_handed_reg && !u_model.e_seq_open_reg &&
                  !u_model.e_rec_open_reg && !u_model.e_rewrite_reg);
          assert (u_dut.u_ring.word_reg == (u_model.e_words_reg != 2'd0));
        end
        S_CMD: begin
          assert (u_model.e_fetched_reg && !u_model.e_fetch_err_reg && !u_model.e_handed_reg &&
                  !u_model.e_seq_open_reg);
          assert (!u_model.e_rec_open_reg && !u_model.e_rewrite_reg && u_model.e_words_reg == 2'd2);
        end
        S_EXEC: begin
          assert (u_model.e_handed_reg && u_model.e_seq_open_reg && !u_model.e_seq_done_reg &&
                  !u_model.e_rec_open_reg);
          assert (!u_model.e_rewrite_reg);
        end
        S_ROOM, S_WRITE: begin
          assert (status_ready && !u_model.e_rec_open_reg);
        end
        S_WRITE_WAIT: begin
          assert (status_ready && u_model.e_rec_open_reg);
        end
        default: begin
          assert (status_ready && !u_model.e_rec_open_reg && u_model.e_rewrite_reg);
        end
      endcase
      if (ring_state == S_CLEAR) begin
        assert (u_model.enable_d1_reg);
      end
      if (ring_state == S_FETCH && !u_model.fetch_wait_reg) begin
        assert (u_model.enable_d2_reg);
      end
      if (u_model.fetch_wait_reg) begin
        assert (ring_state == S_FETCH || ring_state == S_FETCH_WAIT);
      end

      // descriptor, status and record copies
      if (u_model.e_words_reg != 2'd0) begin
        assert (u_dut.u_ring.op_reg == u_model.e_op_reg);
        assert (u_dut.u_ring.set_reg == u_model.e_set_reg);
        assert (u_dut.u_ring.tag_reg == u_model.e_tag_reg);
        assert (u_dut.u_ring.addr_a_reg == u_model.e_addr_a_reg);
        assert (u_dut.u_ring.addr_b_reg == u_model.e_addr_b_reg);
        assert (u_dut.u_ring.addr_key_reg == u_model.e_addr_key_reg);
      end
      if (u_model.e_words_reg == 2'd2) begin
        assert (u_dut.u_ring.addr_out_reg == u_model.e_addr_out_reg);
      end
      if (u_model.e_fetched_reg) begin
        assert (u_dut.u_ring.desc_err_reg == u_model.e_fetch_err_reg);
      end
      if (status_ready) begin
        assert (u_dut.u_ring.status_reg == u_model.expect_status);
      end
      if (u_model.e_rec_open_reg || u_model.e_rewrite_reg) begin
        assert (d_wr_data == u_model.e_record_reg);
        assert (u_dut.u_ring.wr_addr_reg == u_model.record_addr);
      end
      if (ring_state == S_WRITE || ring_state == S_WRITE_WAIT) begin
        assert (records < cpl_mask);
        assert (u_dut.u_ring.wr_addr_reg == u_model.record_addr);
      end

      // own cycles spent on the entry so far, by engine state
      assert (own_cycles <= own_cycles_max);
      assert (!status_d1_reg || (ring_state == S_ROOM && u_model.record_room));
      assert (!status_d2_reg || ring_state == S_WRITE);
      assert (!record_ok_d1_reg || ring_state == S_IDLE);
    end
  end

  // Response bounds, free but fixed for the run. sm_dma keeps a request or a
  // transfer waiting for at most dma_bound_reg cycles, and sm_seq a command
  // for at most seq_bound_reg cycles. Then the record response comes within
  // the 9 own cycles and four waits on sm_dma and two on sm_seq, counted from
  // the first cycle in which progress is owed.
  reg  [2:0] dma_bound_reg;
  reg  [2:0] seq_bound_reg;
  reg  [2:0] dma_wait_reg;
  reg  [2:0] seq_wait_reg;
  reg  [6:0] progress_cycles_reg;
  reg  [6:0] progress_waits_reg;
  wire [6:0] progress_bound = 7'd9 + {2'd0, dma_bound_reg, 2'd0} + {3'd0, seq_bound_reg, 1'b0};
  wire       progress_wait = u_model.dma_wait || u_model.seq_wait;

  always @(posedge clk) begin
    dma_bound_reg <= dma_bound_reg;
    seq_bound_reg <= seq_bound_reg;

    if (!rst_n_reg || !u_model.dma_wait) begin
      dma_wait_reg <= 3'd0;
    end else if (dma_wait_reg != 3'd7) begin
      dma_wait_reg <= dma_wait_reg + 1'b1;
    end
    if (!rst_n_reg || !u_model.seq_wait) begin
      seq_wait_reg <= 3'd0;
    end else if (seq_wait_reg != 3'd7) begin
      seq_wait_reg <= seq_wait_reg + 1'b1;
    end

    if (!rst_n_reg || !u_model.progress_owed || u_model.rec_back) begin
      progress_cycles_reg <= 7'd0;
      progress_waits_reg  <= 7'd0;
    end else begin
      if (progress_cycles_reg != 7'h7F) begin
        progress_cycles_reg <= progress_cycles_reg + 1'b1;
      end
      if (progress_wait && progress_waits_reg != 7'h7F) begin
        progress_waits_reg <= progress_waits_reg + 1'b1;
      end
    end
  end

  // waits so far on the entry, by engine state
  reg [6:0] waits_max;

  always @(*) begin
    case (ring_state)
      S_FETCH:      waits_max = {4'd0, dma_wait_reg};
      S_FETCH_WAIT: waits_max = {4'd0, dma_bound_reg} + {4'd0, dma_wait_reg};
      S_CMD:        waits_max = {3'd0, dma_bound_reg, 1'b0} + {4'd0, seq_wait_reg};
      S_EXEC: begin
        waits_max = {3'd0, dma_bound_reg, 1'b0} + {4'd0, seq_bound_reg} + {4'd0, seq_wait_reg};
      end
      S_ROOM: waits_max = {3'd0, dma_bound_reg, 1'b0} + {3'd0, seq_bound_reg, 1'b0};
      S_WRITE: begin
        waits_max = {3'd0, dma_bound_reg, 1'b0} + {3'd0, seq_bound_reg, 1'b0} +
                    {4'd0, dma_wait_reg};
      end
      S_WRITE_WAIT: begin
        waits_max = {3'd0, dma_bound_reg, 1'b0} + {4'd0, dma_bound_reg} +
                    {3'd0, seq_bound_reg, 1'b0} + {4'd0, dma_wait_reg};
      end
      default: waits_max = 7'd0;
    endcase
  end

  always @(*) begin
    if (rst_n_reg && RESPONSE_BOUNDS != 0) begin
      if (dma_wait_reg >= dma_bound_reg) begin
        assume (!u_model.dma_wait);
      end
      if (seq_wait_reg >= seq_bound_reg) begin
        assume (!u_model.seq_wait);
      end

      a_progress_bounded : assert (progress_cycles_reg < progress_bound);

      assert (dma_wait_reg <= dma_bound_reg);
      assert (seq_wait_reg <= seq_bound_reg);
      assert (progress_cycles_reg == {3'd0, own_cycles} + progress_waits_reg);
      assert (progress_waits_reg <= waits_max);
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
      if (u_model.halt) seen_halt_reg <= 1'b1;
      if (u_model.resume && u_model.m_halted_reg && seen_halt_reg) seen_resume_reg <= 1'b1;
      if (u_model.rec_fail) seen_fatal_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n_reg) begin
      if (COVER_GOAL == 1) cover (seen_resume_reg && u_model.cmd_fire);
      if (COVER_GOAL == 2) cover (seen_fatal_reg && u_model.rec_ok && u_model.e_handed_reg);
      if (COVER_GOAL == 3)
        cover (u_model.rec_ok && head_index == cmd_mask && head_index != {IDX_W{1'b0}});
      if (COVER_GOAL == 4) begin
        cover (u_model.rec_ok && d_wr_data[48+:8] == {6'd0, ST_AXI_ERROR} &&
               u_model.e_fetch_err_reg);
      end
    end
  end

endmodule
