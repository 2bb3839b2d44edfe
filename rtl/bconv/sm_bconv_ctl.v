// Pass control of the base converter. A pass first reads its conversion block
// from the constant RAM and the p, mu and HALF_P of its primes from the prime
// table, routing every constant to the input stage, the elements or sm_scale.
// It then stays in ST_RUN until the tile logic reports all 32 tiles stored.
// A kind that the rotation build leaves out completes at once, with no
// constant read, no transfer and no output.
module sm_bconv_ctl #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // common unit parameter, no address lives here
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40,
    /* verilator lint_on UNUSEDPARAM */
    parameter STEP_W = 6,
    parameter M_W = 5,
    parameter IDX_W = 4,
    parameter CIDX_W = 4,
    parameter SLICE_W = 1,
    parameter GROUP_W = 7,
    parameter TILE_OUT_W = 11,
    parameter SHIFT_W = 3,
    parameter ROTATION = 0
) (
    input clk,
    input rst_n,
    input flush,

    // column pass queue head
    input         accept,
    input  [ 2:0] pass_kind,
    input  [ 2:0] pass_digit,
    input  [12:0] pass_dir,
    input  [ 4:0] pass_logn,
    input         all_stored,
    output        pass_done,
    output        ctl_idle,

    // constant RAM and prime table
    output        crd_valid,
    output [12:0] crd_addr,
    input  [31:0] crd_data,
    output [ 4:0] tbl_entry,
    input  [31:0] tbl_p,
    input  [31:0] tbl_mu,
    input  [31:0] tbl_half_p,

    // pass shape
    output                  stream,
    output                  run,
    output                  tiles_init,
    output [       M_W-1:0] cfg_n,
    output [       M_W-1:0] cfg_nout,
    output                  cfg_raw,
    output                  cfg_round,
    output [    STEP_W-1:0] cfg_steps,
    output [    STEP_W-1:0] cfg_gap,
    output [       M_W-1:0] cfg_pairs,
    output [   SHIFT_W-1:0] cfg_shift,
    output [  LOGN_MAX-4:0] cfg_tile_words,
    output [  LOGN_MAX-9:0] cfg_tile_words_last,
    output [   GROUP_W-1:0] cfg_group_last,
    output [TILE_OUT_W-1:0] cfg_tile_out_last,

    // constants to the input stage
    output             in_ld_valid,
    output [IDX_W-1:0] in_ld_idx,
    output [      1:0] in_ld_field,
    output [     31:0] in_ld_data,
    output             prime_valid,
    output [IDX_W-1:0] prime_idx,
    output [     31:0] prime_p,
    output [     31:0] prime_mu,
    output [     31:0] prime_half,

    // constants to the elements
    output              pe_ld_valid,
    output [   M_W-1:0] pe_ld_pe,
    output [CIDX_W-1:0] pe_ld_idx,
    output [      31:0] pe_ld_data,

    // constants to sm_scale
    output           scale_ld_valid,
    output           scale_ld_is_c,
    output [M_W-1:0] scale_ld_m,
    output [   31:0] scale_ld_data,
    output [   31:0] scale_ld_mu
);

  // The shared definitions carry constants and helpers this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam IN_ENTRIES = 4 * BLK_IN_WORDS;
  localparam OUT_ENTRIES = 20;
  localparam IN_ENTRY_W = 4;
  localparam OFF_W = 10;
  localparam TW_W = LOGN_MAX - 8;
  localparam [SHIFT_W:0] SLICE_SHIFT = SLICE_W[SHIFT_W:0];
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

  reg [ST_W-1:0] state_reg;
  reg pass_done_reg;

  // pass
  reg [COL_KIND_W-1:0] kind_reg;
  reg [SHIFT_W-1:0] shift_reg;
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

  integer k;

  // log2 N is 12 to 14, so log2 N - 8 fits three bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOGN_FW-1:0] logn_full = pass_logn - 5'd8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] logn_shift = logn_full[SHIFT_W-1:0];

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
  wire kind_built = !ROTATION || (pass_kind == COL_MODUP) || (pass_kind == COL_PCONV);
  wire [CONST_AW-1:0]     dir_word = (pass_kind == COL_MODUP) ?
                                     {{(CONST_AW-DIGIT_W){1'b0}}, pass_digit} + DIR_MODUP :
                                     {{(CONST_AW-COL_KIND_W){1'b0}}, pass_kind};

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
          if (accept && kind_built) begin
            state_reg     <= ST_DIR;
            crd_valid_reg <= 1'b1;
          end else if (accept) begin
            pass_done_reg <= 1'b1;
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
          if (all_stored) begin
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
      kind_reg <= pass_kind;
    end
  end

  // derived shape, stable from the header on
  always @(posedge clk) begin
    raw_reg <= !ROTATION && (kind_reg == COL_SCALE_A);
    round_reg <= (kind_reg != COL_PCONV);
    pconv_reg <= (kind_reg == COL_PCONV);
    steps_reg <= raw_reg ? {1'b0, n_reg} + {1'b0, nout_reg} : {1'b0, n_reg};
    pairs_reg <= (nout_reg + 1'b1) >> 1;
    gap_reg <= ({1'b0, pairs_reg} > steps_reg) ? {1'b0, pairs_reg} - steps_reg : {STEP_W{1'b0}};
    tile_words_reg <= {{(WIDX_W - 1) {1'b0}}, 1'b1} << shift_reg;
    tile_words_last_reg <= ({{(TW_W - 1) {1'b0}}, 1'b1} << shift_reg) - 1'b1;
    group_last_reg <= ({{(GROUP_W - 1) {1'b0}}, 1'b1} << ({1'b0, shift_reg} + SLICE_SHIFT)) - 1'b1;
    tile_out_last_reg <= ({{(TILE_OUT_W - M_W) {1'b0}}, nout_reg} << shift_reg) - 1'b1;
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

  assign pass_done = pass_done_reg;
  assign ctl_idle = (state_reg == ST_IDLE);

  assign crd_valid = crd_valid_reg;
  assign crd_addr = crd_addr_reg;
  assign tbl_entry = tbl_entry_reg;

  assign stream              = (state_reg == ST_TBL) || (state_reg == ST_CONST) ||
                               (state_reg == ST_CONST_WAIT) || (state_reg == ST_RUN);
  assign run = (state_reg == ST_RUN);
  assign tiles_init = (state_reg == ST_HDR_WAIT);
  assign cfg_n = n_reg;
  assign cfg_nout = nout_reg;
  assign cfg_raw = raw_reg;
  assign cfg_round = round_reg;
  assign cfg_steps = steps_reg;
  assign cfg_gap = gap_reg;
  assign cfg_pairs = pairs_reg;
  assign cfg_shift = shift_reg;
  assign cfg_tile_words = tile_words_reg;
  assign cfg_tile_words_last = tile_words_last_reg;
  assign cfg_group_last = group_last_reg;
  assign cfg_tile_out_last = tile_out_last_reg;

  assign in_ld_valid = in_ld_valid_reg;
  assign in_ld_idx = in_ld_idx_reg;
  assign in_ld_field = in_ld_field_reg;
  assign in_ld_data = in_ld_data_reg;
  assign prime_valid = prime_valid_reg;
  assign prime_idx = prime_idx_reg;
  assign prime_p = prime_p_reg;
  assign prime_mu = prime_mu_reg;
  assign prime_half = prime_half_reg;

  assign pe_ld_valid = pe_ld_valid_reg;
  assign pe_ld_pe = pe_ld_pe_reg;
  assign pe_ld_idx = pe_ld_idx_reg;
  assign pe_ld_data = pe_ld_data_reg;

  assign scale_ld_valid = scale_ld_valid_reg;
  assign scale_ld_is_c = scale_ld_is_c_reg;
  assign scale_ld_m = scale_ld_m_reg;
  assign scale_ld_data = scale_ld_data_reg;
  assign scale_ld_mu = scale_ld_mu_reg;

endmodule
