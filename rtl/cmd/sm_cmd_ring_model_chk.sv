// Host view of the command ring, shared by the simulation checker and the ring
// proof. It keeps the ring registers as the host last wrote them, follows the
// entry at the ring head from fetch to record, and works out what the engine
// may do next. It asserts nothing itself: each shell checks the verdicts below
// against the engine's handshakes in its own form.
module sm_cmd_ring_model_chk #(
    parameter AXI_ADDR_W = 40
) (
    input clk,
    input rst_n,

    // host
    input [15:2] s_axil_awaddr,
    input        s_axil_awvalid,
    input        s_axil_awready,
    input [31:0] s_axil_wdata,
    input        s_axil_bvalid,
    input        s_axil_bready,
    input [15:2] s_axil_araddr,
    input        s_axil_arvalid,
    input        s_axil_arready,
    input [31:0] s_axil_rdata,

    // descriptor and record port
    input                  d_rd_valid,
    input                  d_rd_ready,
    input [AXI_ADDR_W-1:0] d_rd_addr,
    input                  d_rdata_valid,
    // reserved descriptor bytes and address bits above AXI_ADDR_W are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input [         255:0] d_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input                  d_rd_done,
    input                  d_rd_err,
    input                  d_wr_valid,
    input                  d_wr_ready,
    input [AXI_ADDR_W-1:0] d_wr_addr,
    input [         255:0] d_wr_data,
    input                  d_wr_done,
    input                  d_wr_err,

    // sm_seq
    input                  cmd_valid,
    input                  cmd_ready,
    input [           7:0] cmd_opcode,
    input [           2:0] cmd_set,
    input [AXI_ADDR_W-1:0] cmd_addr_a,
    input [AXI_ADDR_W-1:0] cmd_addr_b,
    input [AXI_ADDR_W-1:0] cmd_addr_key,
    input [AXI_ADDR_W-1:0] cmd_addr_out,
    input                  cpl_valid,
    input                  cpl_ready,
    input [           1:0] cpl_status
);

  localparam AW = AXI_ADDR_W;
  localparam HI_W = AW - 32;
  localparam IDX_W = 12;

  `include "cmd/sm_cmd_ring_regs.vh"

  function [IDX_W-1:0] f_mask;
    input [3:0] log2size;
    integer b;
    begin
      for (b = 0; b < IDX_W; b = b + 1) begin
        f_mask[b] = log2size > b[3:0];
      end
    end
  endfunction

  // ring registers, updated where the spec says writes take effect
  reg m_enable_reg;
  reg [3:0] m_cmd_log2_reg;
  reg [3:0] m_cpl_log2_reg;
  reg [31:0] m_cmd_base_lo_reg;
  reg [HI_W-1:0] m_cmd_base_hi_reg;
  reg [31:0] m_cpl_base_lo_reg;
  reg [HI_W-1:0] m_cpl_base_hi_reg;
  reg [IDX_W-1:0] m_tail_reg;
  reg [IDX_W-1:0] m_head_reg;
  reg [IDX_W-1:0] m_cpl_head_reg;
  reg [IDX_W-1:0] m_cpl_tail_reg;
  reg m_halted_reg;
  reg m_fatal_reg;

  wire [IDX_W-1:0] cmd_mask = f_mask(m_cmd_log2_reg);
  wire [IDX_W-1:0] cpl_mask = f_mask(m_cpl_log2_reg);
  wire [IDX_W-1:0] head_index = m_head_reg;
  wire [IDX_W-1:0] tail_index = m_cpl_tail_reg;
  wire [IDX_W-1:0] pending = (m_tail_reg - m_head_reg) & cmd_mask;
  wire [IDX_W-1:0] records = (m_cpl_tail_reg - m_cpl_head_reg) & cpl_mask;
  wire active = pending != {IDX_W{1'b0}};
  wire [AW-1:0] cmd_base = {m_cmd_base_hi_reg, m_cmd_base_lo_reg};
  wire [AW-1:0] cpl_base = {m_cpl_base_hi_reg, m_cpl_base_lo_reg};
  wire [AW-1:0] fetch_addr = cmd_base + {{(AW - IDX_W - 6) {1'b0}}, head_index, 6'd0};
  wire [AW-1:0] record_addr = cpl_base + {{(AW - IDX_W - 5) {1'b0}}, tail_index, 5'd0};

  // the write in flight, applied at its response handshake
  // w_open_reg is read only by the proof's invariants
  /* verilator lint_off UNUSEDSIGNAL */
  reg w_open_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] w_addr_reg;
  reg [31:0] w_data_reg;
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire w_ctrl = b_fire && w_addr_reg == REG_CTRL;
  wire resume = w_ctrl && w_data_reg[CTRL_RESUME];
  wire fatal_clear = w_ctrl && w_data_reg[CTRL_FATAL_CLEAR] && m_fatal_reg;
  wire [IDX_W-1:0] w_index = w_data_reg[IDX_W-1:0];
  wire [IDX_W-1:0] w_size_mask = f_mask(w_data_reg[3:0]);
  wire cmd_resize = b_fire && w_addr_reg == REG_CMD_LOG2SIZE;
  wire cpl_resize = b_fire && w_addr_reg == REG_CPL_LOG2SIZE;

  // ring registers the host may write
  wire setup_write = w_addr_reg == REG_CMD_BASE_LO || w_addr_reg == REG_CMD_BASE_HI ||
                     w_addr_reg == REG_CMD_LOG2SIZE || w_addr_reg == REG_CPL_BASE_LO ||
                     w_addr_reg == REG_CPL_BASE_HI || w_addr_reg == REG_CPL_LOG2SIZE;
  wire ring_write = setup_write || w_addr_reg == REG_CTRL || w_addr_reg == REG_CMD_TAIL ||
                    w_addr_reg == REG_CPL_HEAD;

  // entry at the model head
  reg e_fetch_open_reg;
  reg [1:0] e_words_reg;
  reg e_fetched_reg;
  reg e_fetch_err_reg;
  reg e_handed_reg;
  reg e_seq_open_reg;
  reg e_seq_done_reg;
  reg [1:0] e_status_reg;
  reg e_rec_open_reg;
  reg e_rewrite_reg;
  reg [255:0] e_record_reg;
  reg [7:0] e_op_reg;
  reg [2:0] e_set_reg;
  reg [31:0] e_tag_reg;
  reg [AW-1:0] e_addr_a_reg;
  reg [AW-1:0] e_addr_b_reg;
  reg [AW-1:0] e_addr_key_reg;
  reg [AW-1:0] e_addr_out_reg;

  wire fetch_fire = d_rd_valid && d_rd_ready;
  wire cmd_fire = cmd_valid && cmd_ready;
  wire cpl_fire = cpl_valid && cpl_ready;
  wire rec_fire = d_wr_valid && d_wr_ready;
  wire rec_back = d_wr_done && e_rec_open_reg;
  wire rec_ok = rec_back && !d_wr_err;
  wire rec_fail = rec_back && d_wr_err;
  wire [1:0] expect_status = e_fetch_err_reg ? ST_AXI_ERROR : e_status_reg;
  wire [31:0] expect_tag = e_fetch_err_reg ? 32'd0 : e_tag_reg;
  wire halt = rec_ok && expect_status != ST_DONE;

  // engine indices after a record response in this cycle
  wire [IDX_W-1:0] head_stepped = rec_ok ? (head_index + 1'b1) & cmd_mask : head_index;
  wire [IDX_W-1:0] tail_stepped = rec_ok ? (tail_index + 1'b1) & cpl_mask : tail_index;

  always @(posedge clk) begin
    if (!rst_n) begin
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
          REG_CTRL:         m_enable_reg <= w_data_reg[CTRL_ENABLE];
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

      // A size write keeps only the bits below the new size in both indices of
      // its ring. A record response in the same cycle steps the engine's index
      // within the old size first.
      m_head_reg     <= cmd_resize ? head_stepped & w_size_mask : head_stepped;
      m_cpl_tail_reg <= cpl_resize ? tail_stepped & w_size_mask : tail_stepped;
      if (cmd_resize) begin
        m_tail_reg <= m_tail_reg & w_size_mask;
      end
      if (cpl_resize) begin
        m_cpl_head_reg <= m_cpl_head_reg & w_size_mask;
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
      w_addr_reg <= {s_axil_awaddr, 2'b00};
      w_data_reg <= s_axil_wdata;
    end
  end

  // entry bookkeeping
  always @(posedge clk) begin
    if (!rst_n || rec_ok) begin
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

  // register reads, sampled in the cycle after the address handshake
  reg r_decode_reg;
  reg r_checked_reg;
  reg [15:0] r_addr_reg;
  reg [31:0] r_expect_reg;
  reg [31:0] r_mask_reg;
  wire read_known = r_addr_reg == REG_STATUS || r_addr_reg == REG_CMD_HEAD ||
                    r_addr_reg == REG_CPL_TAIL;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_decode_reg <= 1'b0;
    end else begin
      r_decode_reg <= s_axil_arvalid && s_axil_arready;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      r_addr_reg <= {s_axil_araddr, 2'b00};
    end
    if (r_decode_reg) begin
      r_checked_reg <= read_known;
      r_mask_reg    <= 32'hFFFF_FFFF;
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
    fetch_wait_reg <= rst_n && d_rd_valid;
  end

  // verdicts, checked by the shells on the handshake each one names
  wire fetch_enabled = fetch_wait_reg || enable_d2_reg;
  wire fetch_pending = active && !m_halted_reg && !m_fatal_reg;
  wire fetch_first = !e_fetched_reg && !e_fetch_open_reg;
  wire fetch_at_head = d_rd_addr == fetch_addr;
  wire hand_first = e_fetched_reg && !e_fetch_err_reg && !e_handed_reg;
  wire hand_as_fetched = cmd_opcode == e_op_reg && cmd_set == e_set_reg &&
                         cmd_addr_a == e_addr_a_reg && cmd_addr_b == e_addr_b_reg &&
                         cmd_addr_key == e_addr_key_reg && cmd_addr_out == e_addr_out_reg;
  wire status_first = e_handed_reg && !e_seq_done_reg;
  wire record_after_command = e_fetched_reg && (e_fetch_err_reg || e_seq_done_reg) &&
                              !e_rec_open_reg && !m_fatal_reg;
  wire record_room = records < cpl_mask;
  wire record_at_tail = d_wr_addr == record_addr;
  wire record_as_expected = d_wr_data[31:0] == expect_tag &&
                            d_wr_data[32+:16] == {4'd0, head_index} &&
                            d_wr_data[48+:8] == {6'd0, expect_status};
  wire record_as_before = d_wr_data == e_record_reg;
  wire read_as_expected = ((s_axil_rdata ^ r_expect_reg) & r_mask_reg) == 32'd0;

  // Progress is owed while an entry is pending, the completion ring has room
  // and the engine either may start the entry or has already fetched it. The
  // count restarts at every record response and stands still while sm_dma or
  // sm_seq holds a handshake or a transfer open, so it holds the engine's own
  // cycles only.
  localparam OWN_CYCLES = 9;

  wire progress_owed = active && !m_fatal_reg && record_room &&
                       (e_fetch_open_reg || e_fetched_reg || (m_enable_reg && !m_halted_reg));
  wire dma_wait = (d_rd_valid && !d_rd_ready) || (e_fetch_open_reg && !d_rd_done) ||
                  (d_wr_valid && !d_wr_ready) || (e_rec_open_reg && !d_wr_done);
  wire seq_wait = (cmd_valid && !cmd_ready) || (e_seq_open_reg && !cpl_valid);

  reg [3:0] own_cycles_reg;

  always @(posedge clk) begin
    if (!rst_n || !progress_owed || rec_back) begin
      own_cycles_reg <= 4'd0;
    end else if (!dma_wait && !seq_wait && own_cycles_reg != 4'hF) begin
      own_cycles_reg <= own_cycles_reg + 1'b1;
    end
  end

  wire progress_in_bound = own_cycles_reg < OWN_CYCLES;

endmodule
