// Column-pass engine. A pass first reads its conversion block from the
// constant RAM and the p, mu and HALF_P of its primes from the prime table,
// then streams 32 coefficient tiles: tile reads from memory into slots 10 and
// 11, conversion through the processing-element array and sm_scale into slots
// 12 and 13, and tile writes back to memory, all double-buffered.
module sm_bconv #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40
) (
    input clk,
    input rst_n,

    // column pass queue head from sm_seq
    input                   pass_valid,
    output                  pass_ready,
    input  [           2:0] pass_kind,
    input  [           2:0] pass_digit,
    input  [          12:0] pass_dir,
    input  [           4:0] pass_logn,
    input  [AXI_ADDR_W-1:0] pass_in_base,
    input  [AXI_ADDR_W-1:0] pass_out_base,
    output                  pass_done,
    // the port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input                   abort,
    /* verilator lint_on SYMRSVDWORD */
    output                  idle,

    // constant RAM and prime table port B in sm_cmd
    output        crd_valid,
    output [12:0] crd_addr,
    input  [31:0] crd_data,
    output [ 4:0] tbl_entry,
    input  [31:0] tbl_p,
    input  [31:0] tbl_mu,
    input  [31:0] tbl_half_p,

    // tile transfers on sm_dma port 1
    output                  x_valid,
    input                   x_ready,
    output                  x_write,
    output [AXI_ADDR_W-1:0] x_addr,
    output [  LOGN_MAX-3:0] x_words,
    output [           3:0] x_slot,
    output [  LOGN_MAX-4:0] x_word,
    output [           7:0] x_tag,
    input                   x_rd_done,
    input  [           7:0] x_rd_done_tag,
    input                   x_wr_done,
    input  [           7:0] x_wr_done_tag,

    // scratchpad client ports 6 (tile reads) and 7 (tile writes)
    output                tin_req_valid,
    input                 tin_req_ready,
    output [         3:0] tin_req_slot,
    output [LOGN_MAX-4:0] tin_req_word,
    input                 tin_rd_valid,
    input  [       255:0] tin_rd_data,
    output                tout_req_valid,
    input                 tout_req_ready,
    output [         3:0] tout_req_slot,
    output [LOGN_MAX-4:0] tout_req_word,
    output [       255:0] tout_req_wdata
);

  // The shared definitions carry constants and helpers this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // array shape
  localparam LANES = NTT_LANES;
  localparam SLICES = WORD_COEFS / LANES;
  localparam SLICE_W = $clog2(SLICES);
  localparam PES = 2 * L_MAX + 1;
  localparam PE_CONSTS = 2 * L_MAX;
  localparam CIDX_W = $clog2(PE_CONSTS);
  localparam IN_MAX = 2 * L_MAX;
  localparam IDX_W = $clog2(IN_MAX);
  localparam STEP_W = 6;
  localparam M_W = 5;
  localparam ACC_CNT_W = 5;
  localparam V_W = 36;
  localparam V_SMALL_W = 5;
  localparam ACC_W = ACC_CNT_W + 62;
  localparam GROUP_W = LOGN_MAX - 8 + SLICE_W;
  localparam TW_W = LOGN_MAX - 8;
  localparam WFIFO_LOG2 = 4;
  localparam CREDITS = 1 << WFIFO_LOG2;
  localparam CREDIT_W = WFIFO_LOG2 + 1;
  localparam TILE_OUT_W = M_W + TW_W;
  localparam TILE_W = 6;
  localparam OFF_W = 10;
  localparam SHIFT_W = 3;
  localparam [SHIFT_W:0] SLICE_SHIFT = SLICE_W[SHIFT_W:0];
  localparam IN_ENTRIES = 4 * BLK_IN_WORDS;
  localparam OUT_ENTRIES = 20;
  localparam IN_ENTRY_W = 4;
  localparam [TILE_W-1:0] TILE_COUNT = TILES;
  localparam [OFF_W-1:0] OFF_CONSTS = BLK_INPUTS;
  localparam [OFF_W-1:0] OFF_HDR_LAST = BLK_INPUTS - 1;

  // pass states
  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_DIR = 4'd1;
  localparam [ST_W-1:0] ST_DIR_WAIT = 4'd2;
  localparam [ST_W-1:0] ST_HDR = 4'd3;
  localparam [ST_W-1:0] ST_HDR_WAIT = 4'd4;
  localparam [ST_W-1:0] ST_TBL = 4'd5;
  localparam [ST_W-1:0] ST_CONST = 4'd6;
  localparam [ST_W-1:0] ST_CONST_WAIT = 4'd7;
  localparam [ST_W-1:0] ST_RUN = 4'd8;

  localparam [CONST_AW-1:0] DIR_MODUP = 4;

  // tag fields of tile transfers
  localparam TAG_BUF = 5;

  reg [ST_W-1:0] state_reg;
  reg pass_done_reg;

  // pass
  reg [COL_KIND_W-1:0] kind_reg;
  reg [SHIFT_W-1:0] shift_reg;
  reg [AXI_ADDR_W-1:0] in_base_reg;
  reg [AXI_ADDR_W-1:0] out_base_reg;
  reg [CONST_AW-1:0] block_reg;
  reg [M_W-1:0] n_reg;
  reg [M_W-1:0] nout_reg;
  reg [ENTRY_W-1:0] in_entry_reg[0:IN_ENTRIES-1];
  reg [ENTRY_W-1:0] out_entry_reg[0:OUT_ENTRIES-1];

  // derived pass shape
  reg raw_reg;
  reg round_reg;
  reg pconv_reg;
  reg [STEP_W-1:0] steps_reg;
  reg [STEP_W-1:0] gap_reg;
  reg [M_W-1:0] pairs_reg;
  reg [WIDX_W-1:0] tile_words_reg;
  reg [TW_W-1:0] tile_words_last_reg;
  reg [GROUP_W-1:0] group_last_reg;
  reg [TILE_OUT_W-1:0] tile_out_last_reg;
  reg [AXI_ADDR_W-1:0] limb_bytes_reg;
  reg [AXI_ADDR_W-1:0] tile_bytes_reg;
  reg [OFF_W-1:0] const_end_reg;
  reg [OFF_W-1:0] out_off_reg;

  // constant RAM reads and their return
  reg crd_valid_reg;
  reg [CONST_AW-1:0] crd_addr_reg;
  reg [OFF_W-1:0] crd_off_reg;
  reg [CONST_RD_LAT-1:0] crd_pipe_valid_reg;
  reg [CONST_RD_LAT-1:0] crd_pipe_dir_reg;
  reg [OFF_W-1:0] crd_pipe_off_reg[0:CONST_RD_LAT-1];
  reg [M_W-1:0] const_m_reg;
  reg [M_W-1:0] const_i_reg;

  // prime table reads and their return
  reg [ENTRY_W-1:0] tbl_entry_reg;
  reg [STEP_W-1:0] tbl_cnt_reg;
  reg tbl_req_valid_reg;
  reg tbl_req_out_reg;
  reg [M_W-1:0] tbl_req_idx_reg;
  reg tbl_pipe_valid_reg;
  reg tbl_pipe_out_reg;
  reg [M_W-1:0] tbl_pipe_idx_reg;

  // constant routing to the datapath
  reg in_ld_valid_reg;
  reg [IDX_W-1:0] in_ld_idx_reg;
  reg [1:0] in_ld_field_reg;
  reg [31:0] in_ld_data_reg;
  reg pe_ld_valid_reg;
  reg [M_W-1:0] pe_ld_pe_reg;
  reg [CIDX_W-1:0] pe_ld_idx_reg;
  reg [31:0] pe_ld_data_reg;
  reg scale_ld_valid_reg;
  reg scale_ld_is_c_reg;
  reg [M_W-1:0] scale_ld_m_reg;
  reg [31:0] scale_ld_data_reg;
  reg [31:0] scale_ld_mu_reg;
  reg prime_valid_reg;
  reg [IDX_W-1:0] prime_idx_reg;
  reg [31:0] prime_p_reg;
  reg [31:0] prime_mu_reg;
  reg [31:0] prime_half_reg;

  // tile bookkeeping
  reg [TILE_W-1:0] feed_tile_reg;
  reg [TILE_W-1:0] feed_done_reg;
  reg [TILE_W-1:0] stored_reg;
  reg [STEP_W-1:0] rd_cnt_reg[0:1];
  reg [M_W-1:0] wr_cnt_reg[0:1];
  reg [1:0] out_free_reg;

  // tile loads
  reg [TILE_W-1:0] load_tile_reg;
  reg [STEP_W-1:0] load_limb_reg;
  reg [AXI_ADDR_W-1:0] load_tile_addr_reg;
  reg [AXI_ADDR_W-1:0] load_addr_reg;
  reg [WIDX_W-1:0] load_word_reg;

  // tile stores
  reg [1:0] store_pending_reg;
  reg [TILE_W-1:0] store_tile_reg;
  reg [M_W-1:0] store_limb_reg;
  reg [AXI_ADDR_W-1:0] store_tile_addr_reg;
  reg [AXI_ADDR_W-1:0] store_addr_reg;
  reg [WIDX_W-1:0] store_word_reg;

  // transfer request
  reg x_valid_reg;
  reg x_write_reg;
  reg [AXI_ADDR_W-1:0] x_addr_reg;
  reg [SLOT_W-1:0] x_slot_reg;
  reg [WIDX_W-1:0] x_word_reg;
  reg [XTAG_W-1:0] x_tag_reg;

  integer k;

  wire flush = abort;
  // log2 N is 12 to 14, so log2 N - 8 fits three bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOGN_FW-1:0] logn_full = pass_logn - 5'd8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] logn_shift = logn_full[SHIFT_W-1:0];
  wire accept = pass_valid && pass_ready;

  // datapath wires
  wire feed_tile_start;
  wire feed_tile_end;
  wire feed_busy;
  wire beat_valid;
  wire [SLICE_W-1:0] beat_slice;
  wire [STEP_W-1:0] beat_step;
  wire beat_first;
  wire beat_last;
  wire bus_valid;
  wire [STEP_W-1:0] bus_step;
  wire bus_first;
  wire bus_last;
  wire [LANES*32-1:0] bus_y;
  wire v_valid;
  wire v_ready;
  wire [LANES*V_W-1:0] v_data;
  wire array_valid;
  wire array_odd;
  wire [M_W-1:0] array_k;
  wire [LANES*ACC_W-1:0] array_acc0;
  wire [LANES*ACC_W-1:0] array_acc1;
  wire res_valid;
  wire res_odd;
  wire [M_W-1:0] res_k;
  wire [LANES*32-1:0] res0;
  wire [LANES*32-1:0] res1;
  wire wr_pop;
  wire wr_tile_done;

  // constant routing
  wire crd_ret = crd_pipe_valid_reg[CONST_RD_LAT-1];
  wire crd_ret_dir = crd_pipe_dir_reg[CONST_RD_LAT-1];
  wire [OFF_W-1:0] crd_ret_off = crd_pipe_off_reg[CONST_RD_LAT-1];
  wire [IDX_W+1:0] crd_in_rel = crd_ret_off[IDX_W+1:0] - OFF_CONSTS[IDX_W+1:0];
  wire crd_is_in = !crd_ret_dir && (crd_ret_off >= OFF_CONSTS) && (crd_ret_off < out_off_reg);
  wire crd_is_out = !crd_ret_dir && (crd_ret_off >= out_off_reg);
  wire crd_busy = |crd_pipe_valid_reg;
  wire [OFF_W-1:0]        out_const_words = {{(OFF_W-M_W){1'b0}}, nout_reg} *
                                      ({{(OFF_W-M_W){1'b0}}, n_reg} + 1'b1);
  wire [31:0] crd_ret_word = {{(32 - OFF_W) {1'b0}}, crd_ret_off};
  wire [CONST_AW-1:0]     dir_word = (pass_kind == COL_MODUP) ?
                                     {{(CONST_AW-DIGIT_W){1'b0}}, pass_digit} + DIR_MODUP :
                                     {{(CONST_AW-COL_KIND_W){1'b0}}, pass_kind};

  // tiles
  wire feed_buf = feed_tile_reg[0];
  wire                    tile_go = (feed_tile_reg != TILE_COUNT) &&
                                    (rd_cnt_reg[feed_buf] == steps_reg) && out_free_reg[feed_buf];
  wire                    loading = (state_reg == ST_TBL) || (state_reg == ST_CONST) ||
                                    (state_reg == ST_CONST_WAIT) || (state_reg == ST_RUN);
  wire [TILE_W-1:0] load_limit = feed_done_reg + {{(TILE_W - 2) {1'b0}}, 2'd2};
  wire can_load = loading && (load_tile_reg != TILE_COUNT) && (load_tile_reg < load_limit);
  wire can_store = (store_pending_reg != 2'd0);
  wire x_free = !x_valid_reg || x_ready;
  wire issue_store = x_free && can_store;
  wire issue_load = x_free && !can_store && can_load;
  wire load_last = (load_limb_reg == steps_reg - 1'b1);
  wire store_last = (store_limb_reg == nout_reg - 1'b1);
  wire rd_done_buf = x_rd_done_tag[TAG_BUF];
  wire wr_done_buf = x_wr_done_tag[TAG_BUF];
  wire wr_tile_stored = x_wr_done && (wr_cnt_reg[wr_done_buf] == nout_reg - 1'b1);

  // pass sequence
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg     <= ST_IDLE;
      pass_done_reg <= 1'b0;
      crd_valid_reg <= 1'b0;
      tbl_cnt_reg   <= {STEP_W{1'b0}};
    end else begin
      pass_done_reg <= 1'b0;
      crd_valid_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            state_reg     <= ST_DIR;
            crd_valid_reg <= 1'b1;
          end
        end
        ST_DIR: begin
          state_reg <= ST_DIR_WAIT;
        end
        ST_DIR_WAIT: begin
          if (crd_ret && crd_ret_dir) begin
            state_reg     <= ST_HDR;
            crd_valid_reg <= 1'b1;
          end
        end
        ST_HDR: begin
          crd_valid_reg <= (crd_off_reg != OFF_HDR_LAST);
          if (crd_off_reg == OFF_HDR_LAST) begin
            state_reg <= ST_HDR_WAIT;
          end
        end
        ST_HDR_WAIT: begin
          if (!crd_busy) begin
            state_reg   <= ST_TBL;
            tbl_cnt_reg <= {STEP_W{1'b0}};
          end
        end
        ST_TBL: begin
          tbl_cnt_reg <= tbl_cnt_reg + 1'b1;
          if (tbl_cnt_reg == {1'b0, n_reg} + {1'b0, nout_reg} - 1'b1) begin
            state_reg     <= ST_CONST;
            crd_valid_reg <= 1'b1;
          end
        end
        ST_CONST: begin
          crd_valid_reg <= (crd_off_reg != const_end_reg - 1'b1);
          if (crd_off_reg == const_end_reg - 1'b1) begin
            state_reg <= ST_CONST_WAIT;
          end
        end
        ST_CONST_WAIT: begin
          if (!crd_busy && !tbl_req_valid_reg && !tbl_pipe_valid_reg && !scale_ld_valid_reg) begin
            state_reg <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (stored_reg == TILE_COUNT) begin
            state_reg     <= ST_IDLE;
            pass_done_reg <= 1'b1;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // pass fields
  always @(posedge clk) begin
    if (!rst_n) begin
      shift_reg <= {SHIFT_W{1'b0}};
    end else if (accept) begin
      shift_reg <= logn_shift;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      kind_reg     <= pass_kind;
      in_base_reg  <= pass_in_base;
      out_base_reg <= pass_out_base;
    end
  end

  // derived shape, stable from the header on
  always @(posedge clk) begin
    raw_reg <= (kind_reg == COL_SCALE_A);
    round_reg <= (kind_reg != COL_PCONV);
    pconv_reg <= (kind_reg == COL_PCONV);
    steps_reg <= raw_reg ? {1'b0, n_reg} + {1'b0, nout_reg} : {1'b0, n_reg};
    pairs_reg <= (nout_reg + 1'b1) >> 1;
    gap_reg <= ({1'b0, pairs_reg} > steps_reg) ? {1'b0, pairs_reg} - steps_reg : {STEP_W{1'b0}};
    tile_words_reg <= {{(WIDX_W - 1) {1'b0}}, 1'b1} << shift_reg;
    tile_words_last_reg <= ({{(TW_W - 1) {1'b0}}, 1'b1} << shift_reg) - 1'b1;
    group_last_reg <= ({{(GROUP_W - 1) {1'b0}}, 1'b1} << ({1'b0, shift_reg} + SLICE_SHIFT)) - 1'b1;
    tile_out_last_reg <= ({{(TILE_OUT_W - M_W) {1'b0}}, nout_reg} << shift_reg) - 1'b1;
    limb_bytes_reg <= {{(AXI_ADDR_W - 1) {1'b0}}, 1'b1} << ({2'b00, shift_reg} + 5'd10);
    tile_bytes_reg <= {{(AXI_ADDR_W - 1) {1'b0}}, 1'b1} << ({2'b00, shift_reg} + 5'd5);
    out_off_reg <= OFF_CONSTS + {{(OFF_W - M_W - 2) {1'b0}}, n_reg, 2'b00};
    const_end_reg <= out_off_reg + out_const_words;
  end

  // constant RAM requests
  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      crd_addr_reg <= pass_dir + dir_word;
      crd_off_reg  <= {OFF_W{1'b0}};
    end else if (state_reg == ST_DIR_WAIT) begin
      crd_addr_reg <= crd_data[CONST_AW-1:0];
      crd_off_reg  <= {OFF_W{1'b0}};
    end else if (state_reg == ST_TBL) begin
      crd_addr_reg <= block_reg + {{(CONST_AW - OFF_W) {1'b0}}, OFF_CONSTS};
      crd_off_reg  <= OFF_CONSTS;
    end else if (crd_valid_reg) begin
      crd_addr_reg <= crd_addr_reg + 1'b1;
      crd_off_reg  <= crd_off_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      crd_pipe_valid_reg <= {CONST_RD_LAT{1'b0}};
    end else begin
      crd_pipe_valid_reg <= {crd_pipe_valid_reg[CONST_RD_LAT-2:0], crd_valid_reg};
    end
  end

  always @(posedge clk) begin
    crd_pipe_dir_reg    <= {crd_pipe_dir_reg[CONST_RD_LAT-2:0], state_reg == ST_DIR};
    crd_pipe_off_reg[0] <= crd_off_reg;
    for (k = 1; k < CONST_RD_LAT; k = k + 1) begin
      crd_pipe_off_reg[k] <= crd_pipe_off_reg[k-1];
    end
  end

  // block header and prime entries
  always @(posedge clk) begin
    if (crd_ret && crd_ret_dir) begin
      block_reg <= crd_data[CONST_AW-1:0];
    end
    if (crd_ret && !crd_ret_dir && crd_ret_off == {OFF_W{1'b0}}) begin
      n_reg    <= crd_data[M_W-1:0];
      nout_reg <= crd_data[8+:M_W];
    end
    for (k = 0; k < IN_ENTRIES; k = k + 1) begin
      if (crd_ret && !crd_ret_dir && crd_ret_word == BLK_IN_ENTRIES + k / 4) begin
        in_entry_reg[k] <= crd_data[(k%4)*8+:ENTRY_W];
      end
    end
    for (k = 0; k < OUT_ENTRIES; k = k + 1) begin
      if (crd_ret && !crd_ret_dir && crd_ret_word == BLK_OUT_ENTRIES + k / 4) begin
        out_entry_reg[k] <= crd_data[(k%4)*8+:ENTRY_W];
      end
    end
  end

  // output constants: C_m, then M_0m .. M_{n-1},m
  always @(posedge clk) begin
    if (state_reg == ST_TBL) begin
      const_m_reg <= {M_W{1'b0}};
      const_i_reg <= {M_W{1'b0}};
    end else if (crd_ret && crd_is_out) begin
      if (const_i_reg == n_reg) begin
        const_i_reg <= {M_W{1'b0}};
        const_m_reg <= const_m_reg + 1'b1;
      end else begin
        const_i_reg <= const_i_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_ld_valid_reg <= 1'b0;
      pe_ld_valid_reg <= 1'b0;
      scale_ld_valid_reg <= 1'b0;
      prime_valid_reg    <= 1'b0;
    end else begin
      in_ld_valid_reg <= crd_ret && crd_is_in;
      pe_ld_valid_reg <= crd_ret && crd_is_out && ((const_i_reg != {M_W{1'b0}}) || raw_reg);
      scale_ld_valid_reg <= (crd_ret && crd_is_out && (const_i_reg == {M_W{1'b0}})) ||
                         (tbl_pipe_valid_reg && tbl_pipe_out_reg);
      prime_valid_reg <= tbl_pipe_valid_reg && !tbl_pipe_out_reg;
    end
  end

  // SCALE_A keeps lambda_m in the element as constant n, for the diagonal step
  always @(posedge clk) begin
    in_ld_idx_reg <= crd_in_rel[IDX_W+1:2];
    in_ld_field_reg <= crd_in_rel[1:0];
    in_ld_data_reg <= crd_data;
    pe_ld_pe_reg <= const_m_reg;
    pe_ld_idx_reg   <= (const_i_reg == {M_W{1'b0}}) ? n_reg[CIDX_W-1:0] : const_i_reg[CIDX_W-1:0] - 1'b1;
    pe_ld_data_reg <= crd_data;
    scale_ld_is_c_reg <= !tbl_pipe_valid_reg;
    scale_ld_m_reg <= tbl_pipe_valid_reg ? tbl_pipe_idx_reg : const_m_reg;
    scale_ld_data_reg <= tbl_pipe_valid_reg ? tbl_p : crd_data;
    scale_ld_mu_reg <= tbl_mu;
    prime_idx_reg <= tbl_pipe_idx_reg[IDX_W-1:0];
    prime_p_reg <= tbl_p;
    prime_mu_reg <= tbl_mu;
    prime_half_reg <= pconv_reg ? tbl_half_p : 32'd0;
  end

  // prime table reads, inputs first
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tbl_req_valid_reg  <= 1'b0;
      tbl_pipe_valid_reg <= 1'b0;
    end else begin
      tbl_req_valid_reg  <= (state_reg == ST_TBL);
      tbl_pipe_valid_reg <= tbl_req_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_entry_reg <= {ENTRY_W{1'b0}};
    end else if (state_reg == ST_TBL) begin
      tbl_entry_reg <= (tbl_cnt_reg < {1'b0, n_reg}) ? in_entry_reg[tbl_cnt_reg[IN_ENTRY_W-1:0]] :
                                                       out_entry_reg[tbl_cnt_reg[M_W-1:0]-n_reg];
    end
  end

  always @(posedge clk) begin
    tbl_req_out_reg <= (tbl_cnt_reg >= {1'b0, n_reg});
    tbl_req_idx_reg  <= (tbl_cnt_reg < {1'b0, n_reg}) ? tbl_cnt_reg[M_W-1:0] :
                                                        tbl_cnt_reg[M_W-1:0] - n_reg;
    tbl_pipe_out_reg <= tbl_req_out_reg;
    tbl_pipe_idx_reg <= tbl_req_idx_reg;
  end

  // tile bookkeeping
  always @(posedge clk) begin
    if (!rst_n || flush || accept) begin
      feed_tile_reg <= {TILE_W{1'b0}};
      feed_done_reg <= {TILE_W{1'b0}};
      stored_reg    <= {TILE_W{1'b0}};
      rd_cnt_reg[0] <= {STEP_W{1'b0}};
      rd_cnt_reg[1] <= {STEP_W{1'b0}};
      wr_cnt_reg[0] <= {M_W{1'b0}};
      wr_cnt_reg[1] <= {M_W{1'b0}};
      out_free_reg  <= 2'b11;
    end else begin
      if (feed_tile_start) begin
        feed_tile_reg          <= feed_tile_reg + 1'b1;
        rd_cnt_reg[feed_buf]   <= {STEP_W{1'b0}};
        out_free_reg[feed_buf] <= 1'b0;
      end
      if (feed_tile_end) begin
        feed_done_reg <= feed_done_reg + 1'b1;
      end
      if (x_rd_done) begin
        rd_cnt_reg[rd_done_buf] <= rd_cnt_reg[rd_done_buf] + 1'b1;
      end
      if (x_wr_done) begin
        if (wr_tile_stored) begin
          wr_cnt_reg[wr_done_buf]   <= {M_W{1'b0}};
          out_free_reg[wr_done_buf] <= 1'b1;
          stored_reg                <= stored_reg + 1'b1;
        end else begin
          wr_cnt_reg[wr_done_buf] <= wr_cnt_reg[wr_done_buf] + 1'b1;
        end
      end
    end
  end

  // tile loads and stores
  always @(posedge clk) begin
    if (!rst_n || flush || accept) begin
      load_tile_reg    <= {TILE_W{1'b0}};
      load_limb_reg    <= {STEP_W{1'b0}};
      store_pending_reg <= 2'd0;
      store_tile_reg    <= {TILE_W{1'b0}};
      store_limb_reg    <= {M_W{1'b0}};
    end else begin
      if (issue_load) begin
        if (load_last) begin
          load_limb_reg <= {STEP_W{1'b0}};
          load_tile_reg <= load_tile_reg + 1'b1;
        end else begin
          load_limb_reg <= load_limb_reg + 1'b1;
        end
      end
      if (issue_store) begin
        if (store_last) begin
          store_limb_reg <= {M_W{1'b0}};
          store_tile_reg <= store_tile_reg + 1'b1;
        end else begin
          store_limb_reg <= store_limb_reg + 1'b1;
        end
      end
      store_pending_reg <= store_pending_reg + {1'b0, wr_tile_done} - {1'b0, issue_store && store_last};
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_HDR_WAIT) begin
      load_tile_addr_reg  <= in_base_reg;
      load_addr_reg       <= in_base_reg;
      load_word_reg       <= {WIDX_W{1'b0}};
      store_tile_addr_reg <= out_base_reg;
      store_addr_reg      <= out_base_reg;
      store_word_reg      <= {WIDX_W{1'b0}};
    end else begin
      if (issue_load) begin
        if (load_last) begin
          load_tile_addr_reg <= load_tile_addr_reg + tile_bytes_reg;
          load_addr_reg      <= load_tile_addr_reg + tile_bytes_reg;
          load_word_reg      <= {WIDX_W{1'b0}};
        end else begin
          load_addr_reg <= load_addr_reg + limb_bytes_reg;
          load_word_reg <= load_word_reg + tile_words_reg;
        end
      end
      if (issue_store) begin
        if (store_last) begin
          store_tile_addr_reg <= store_tile_addr_reg + tile_bytes_reg;
          store_addr_reg      <= store_tile_addr_reg + tile_bytes_reg;
          store_word_reg      <= {WIDX_W{1'b0}};
        end else begin
          store_addr_reg <= store_addr_reg + limb_bytes_reg;
          store_word_reg <= store_word_reg + tile_words_reg;
        end
      end
    end
  end

  // transfer request, stores first
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      x_valid_reg <= 1'b0;
    end else if (x_free) begin
      x_valid_reg <= issue_store || issue_load;
    end
  end

  always @(posedge clk) begin
    if (issue_store) begin
      x_write_reg <= 1'b1;
      x_addr_reg  <= store_addr_reg;
      x_slot_reg  <= store_tile_reg[0] ? SLOT_TILE_OUT1[SLOT_W-1:0] : SLOT_TILE_OUT0[SLOT_W-1:0];
      x_word_reg  <= store_word_reg;
      x_tag_reg   <= {2'b00, store_tile_reg[0], store_limb_reg};
    end else if (issue_load) begin
      x_write_reg <= 1'b0;
      x_addr_reg  <= load_addr_reg;
      x_slot_reg  <= load_tile_reg[0] ? SLOT_TILE_IN1[SLOT_W-1:0] : SLOT_TILE_IN0[SLOT_W-1:0];
      x_word_reg  <= load_word_reg;
      x_tag_reg   <= {2'b00, load_tile_reg[0], load_limb_reg[M_W-1:0]};
    end
  end

  sm_bconv_feed #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .STEP_W     (STEP_W),
      .M_W        (M_W),
      .SLICE_W    (SLICE_W),
      .GROUP_W    (GROUP_W),
      .CREDITS    (CREDITS),
      .CREDIT_W   (CREDIT_W)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .run           (state_reg == ST_RUN),
      .cfg_steps     (steps_reg),
      .cfg_entries   (pairs_reg),
      .cfg_gap       (gap_reg),
      .cfg_tile_words(tile_words_reg),
      .cfg_group_last(group_last_reg),
      .tile_go       (tile_go),
      .tile_start    (feed_tile_start),
      .tile_end      (feed_tile_end),
      .credit_ret    (wr_pop),
      .tin_req_valid (tin_req_valid),
      .tin_req_ready (tin_req_ready),
      .tin_req_slot  (tin_req_slot),
      .tin_req_word  (tin_req_word),
      .beat_valid    (beat_valid),
      .beat_slice    (beat_slice),
      .beat_step     (beat_step),
      .beat_first    (beat_first),
      .beat_last     (beat_last),
      .busy          (feed_busy)
  );

  sm_bconv_in #(
      .LANES  (LANES),
      .IN_MAX (IN_MAX),
      .IDX_W  (IDX_W),
      .STEP_W (STEP_W),
      .SLICE_W(SLICE_W),
      .V_W    (V_W)
  ) u_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cfg_n      ({1'b0, n_reg}),
      .cfg_raw    (raw_reg),
      .cfg_round  (round_reg),
      .ld_valid   (in_ld_valid_reg),
      .ld_idx     (in_ld_idx_reg),
      .ld_field   (in_ld_field_reg),
      .ld_data    (in_ld_data_reg),
      .prime_valid(prime_valid_reg),
      .prime_idx  (prime_idx_reg),
      .prime_p    (prime_p_reg),
      .prime_mu   (prime_mu_reg),
      .prime_half (prime_half_reg),
      .in_valid   (tin_rd_valid && beat_valid),
      .in_slice   (beat_slice),
      .in_step    (beat_step),
      .in_first   (beat_first),
      .in_last    (beat_last),
      .in_data    (tin_rd_data),
      .bus_valid  (bus_valid),
      .bus_step   (bus_step),
      .bus_first  (bus_first),
      .bus_last   (bus_last),
      .bus_y      (bus_y),
      .v_valid    (v_valid),
      .v_ready    (v_ready),
      .v_data     (v_data)
  );

  sm_bconv_array #(
      .LANES (LANES),
      .PES   (PES),
      .CONSTS(PE_CONSTS),
      .CIDX_W(CIDX_W),
      .CNT_W (ACC_CNT_W),
      .STEP_W(STEP_W),
      .M_W   (M_W)
  ) u_array (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .cfg_n    ({1'b0, n_reg}),
      .cfg_nout (nout_reg),
      .cfg_raw  (raw_reg),
      .ld_valid (pe_ld_valid_reg),
      .ld_pe    (pe_ld_pe_reg),
      .ld_idx   (pe_ld_idx_reg),
      .ld_data  (pe_ld_data_reg),
      .in_valid (bus_valid),
      .in_step  (bus_step),
      .in_first (bus_first),
      .in_last  (bus_last),
      .in_y     (bus_y),
      .out_valid(array_valid),
      .out_odd  (array_odd),
      .out_k    (array_k),
      .out_acc0 (array_acc0),
      .out_acc1 (array_acc1)
  );

  sm_scale #(
      .LANES    (LANES),
      .PES      (PES),
      .M_W      (M_W),
      .CNT_W    (ACC_CNT_W),
      .V_W      (V_W),
      .V_SMALL_W(V_SMALL_W)
  ) u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .cfg_raw  (raw_reg),
      .ld_valid (scale_ld_valid_reg),
      .ld_is_c  (scale_ld_is_c_reg),
      .ld_m     (scale_ld_m_reg),
      .ld_data  (scale_ld_data_reg),
      .ld_mu    (scale_ld_mu_reg),
      .in_valid (array_valid),
      .in_odd   (array_odd),
      .in_k     (array_k),
      .in_acc0  (array_acc0),
      .in_acc1  (array_acc1),
      .v_valid  (v_valid),
      .v_ready  (v_ready),
      .v_data   (v_data),
      .out_valid(res_valid),
      .out_odd  (res_odd),
      .out_k    (res_k),
      .out_res0 (res0),
      .out_res1 (res1)
  );

  sm_bconv_wr #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .LANES      (LANES),
      .SLICE_W    (SLICE_W),
      .PES        (PES),
      .M_W        (M_W),
      .FIFO_LOG2  (WFIFO_LOG2),
      .TILE_OUT_W (TILE_OUT_W)
  ) u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .cfg_nout           (nout_reg),
      .cfg_shift          (shift_reg),
      .cfg_tile_words_last(tile_words_last_reg),
      .cfg_tile_out_last  (tile_out_last_reg),
      .in_valid           (res_valid),
      .in_odd             (res_odd),
      .in_k               (res_k),
      .in_res0            (res0),
      .in_res1            (res1),
      .tout_req_valid     (tout_req_valid),
      .tout_req_ready     (tout_req_ready),
      .tout_req_slot      (tout_req_slot),
      .tout_req_word      (tout_req_word),
      .tout_req_wdata     (tout_req_wdata),
      .pop                (wr_pop),
      .tile_done          (wr_tile_done)
  );

  assign pass_ready = rst_n && (state_reg == ST_IDLE) && !abort;
  assign pass_done  = pass_done_reg && !abort;
  assign idle       = (state_reg == ST_IDLE) && !feed_busy;

  assign crd_valid  = crd_valid_reg;
  assign crd_addr   = crd_addr_reg;
  assign tbl_entry  = tbl_entry_reg;

  assign x_valid    = x_valid_reg;
  assign x_write    = x_write_reg;
  assign x_addr     = x_addr_reg;
  assign x_words    = {{(XLEN_W - WIDX_W) {1'b0}}, tile_words_reg};
  assign x_slot     = x_slot_reg;
  assign x_word     = x_word_reg;
  assign x_tag      = x_tag_reg;

endmodule
