// Input stage of the base converter. It takes the coefficients of one input
// limb per cycle, adds HALF_P for PCONV, multiplies by pre_j and forms the
// fixed-point overflow estimate S with 64 fraction bits. The 31 x 96 bit
// fraction product is split into three 32 x 32 products in successive stages.
// The rounded or floored estimate of every group goes to sm_scale through a
// small FIFO, and the products y_j go on to the processing elements. The
// rotation build leaves out the raw inputs of SCALE_A, and with them the
// integer part of every term, which is zero when y_j is below x_j.
module sm_bconv_in #(
    parameter LANES = 4,
    parameter IN_MAX = 16,
    parameter IDX_W = 4,
    parameter STEP_W = 6,
    parameter SLICE_W = 1,
    parameter V_W = 36,
    parameter ROTATION = 0
) (
    input clk,
    input rst_n,
    input flush,

    // pass shape
    input [STEP_W-1:0] cfg_n,
    input              cfg_raw,
    input              cfg_round,

    // per-input constants from the block: pre_j, then F_j in three words
    input             ld_valid,
    input [IDX_W-1:0] ld_idx,
    input [      1:0] ld_field,
    input [     31:0] ld_data,

    // per-input prime table values
    input             prime_valid,
    input [IDX_W-1:0] prime_idx,
    input [     31:0] prime_p,
    input [     31:0] prime_mu,
    input [     31:0] prime_half,

    // tile words with their step
    input               in_valid,
    input [SLICE_W-1:0] in_slice,
    input [ STEP_W-1:0] in_step,
    input               in_first,
    input               in_last,
    input [      255:0] in_data,

    // bus to the processing elements
    output                bus_valid,
    output [  STEP_W-1:0] bus_step,
    output                bus_first,
    output                bus_last,
    output [LANES*32-1:0] bus_y,

    // overflow estimates, one per group
    output                 v_valid,
    input                  v_ready,
    output [LANES*V_W-1:0] v_data
);

  localparam FLD_PRE = 2'd0;
  localparam FLD_F0 = 2'd1;
  localparam FLD_F1 = 2'd2;
  localparam FLD_F2 = 2'd3;
  localparam MM_LAT = 4;
  localparam TERM_W = 96;
  localparam FRAC_W = 64;
  localparam VFIFO_LOG2 = 2;
  localparam SLICE_BITS = LANES * 32;
  localparam TAG_W = ROTATION ? 1 : 32;

  // per-input constants
  reg     [            31:0] pre_reg                         [0:IN_MAX-1];
  reg     [            31:0] f0_reg                          [0:IN_MAX-1];
  reg     [            31:0] f1_reg                          [0:IN_MAX-1];
  reg     [            31:0] f2_reg                          [0:IN_MAX-1];
  reg     [            31:0] p_reg                           [0:IN_MAX-1];
  reg     [            31:0] mu_reg                          [0:IN_MAX-1];
  reg     [            31:0] half_reg                        [0:IN_MAX-1];

  // I0: slice select
  reg                        i0_valid_reg;
  reg     [      STEP_W-1:0] i0_step_reg;
  reg                        i0_first_reg;
  reg                        i0_last_reg;
  reg     [    LANES*32-1:0] i0_x_reg;
  reg     [            31:0] i0_half_reg;
  reg     [            31:0] i0_p_reg;

  // I1: HALF_P add
  reg                        i1_valid_reg;
  reg     [      STEP_W-1:0] i1_step_reg;
  reg                        i1_first_reg;
  reg                        i1_last_reg;
  reg     [    LANES*32-1:0] i1_u_reg;
  reg     [            31:0] i1_pre_reg;
  reg     [            31:0] i1_p_reg;
  reg     [            31:0] i1_mu_reg;

  // step info along the modular multipliers
  reg     [      STEP_W-1:0] mm_step_reg                     [0:MM_LAT-1];
  reg     [      MM_LAT-1:0] mm_first_reg;
  reg     [      MM_LAT-1:0] mm_last_reg;

  // Y: products y_j
  reg                        y_valid_reg;
  reg     [      STEP_W-1:0] y_step_reg;
  reg                        y_first_reg;
  reg                        y_last_reg;
  reg                        y_frac_reg;
  reg     [    LANES*32-1:0] y_reg;

  // fraction stages
  reg                        f1_valid_reg;
  reg     [       IDX_W-1:0] f1_idx_reg;
  reg                        f1_first_reg;
  reg                        f1_last_reg;
  reg                        f1_frac_reg;
  reg     [    LANES*32-1:0] f1_high_reg;
  reg     [    LANES*32-1:0] f1_y_reg;

  reg                        f2_valid_reg;
  reg     [       IDX_W-1:0] f2_idx_reg;
  reg                        f2_first_reg;
  reg                        f2_last_reg;
  reg                        f2_frac_reg;
  reg     [    LANES*64-1:0] f2_prod_reg;
  reg     [    LANES*32-1:0] f2_high_reg;
  reg     [    LANES*32-1:0] f2_y_reg;

  reg                        f3_valid_reg;
  reg                        f3_first_reg;
  reg                        f3_last_reg;
  reg                        f3_frac_reg;
  reg     [    LANES*64-1:0] f3_prod_reg;
  reg     [    LANES*64-1:0] f3_sum_reg;

  reg                        f4_valid_reg;
  reg                        f4_first_reg;
  reg                        f4_last_reg;
  reg                        f4_frac_reg;
  reg     [LANES*TERM_W-1:0] f4_term_reg;

  // estimate accumulators
  reg     [LANES*FRAC_W-1:0] s_lo_reg;
  reg     [       LANES-1:0] s_carry_reg;
  reg     [   LANES*V_W-1:0] s_hi_reg;
  reg                        s_done_reg;

  // all lanes run in lockstep, lane 0 stands for all
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       LANES-1:0] mm_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [    LANES*32-1:0] mm_r;
  wire    [ LANES*TAG_W-1:0] mm_tag;
  wire                       raw = !ROTATION && cfg_raw;
  wire                       mm_rst_n = rst_n && !flush;

  wire    [       IDX_W-1:0] in_idx = in_step[IDX_W-1:0];
  wire    [       IDX_W-1:0] i0_idx = i0_step_reg[IDX_W-1:0];
  wire    [       IDX_W-1:0] y_idx = y_step_reg[IDX_W-1:0];
  wire    [            31:0] y_f0 = f0_reg[y_idx];
  wire    [            31:0] f1_f1 = f1_reg[f1_idx_reg];
  wire    [            31:0] f2_f2 = f2_reg[f2_idx_reg];

  wire    [   LANES*V_W-1:0] v_next;
  // FIFO status is looked at by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       vfifo_in_ready;
  wire    [    VFIFO_LOG2:0] vfifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                    k;

  // constant load
  always @(posedge clk) begin
    if (ld_valid) begin
      case (ld_field)
        FLD_PRE: pre_reg[ld_idx] <= ld_data;
        FLD_F0:  f0_reg[ld_idx] <= ld_data;
        FLD_F1:  f1_reg[ld_idx] <= ld_data;
        FLD_F2:  f2_reg[ld_idx] <= ld_data;
      endcase
    end
    if (prime_valid) begin
      p_reg[prime_idx]    <= prime_p;
      mu_reg[prime_idx]   <= prime_mu;
      half_reg[prime_idx] <= prime_half;
    end
  end

  // valid chain
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      i0_valid_reg <= 1'b0;
      i1_valid_reg <= 1'b0;
      y_valid_reg  <= 1'b0;
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
      f3_valid_reg <= 1'b0;
      f4_valid_reg <= 1'b0;
      s_done_reg   <= 1'b0;
    end else begin
      i0_valid_reg <= in_valid;
      i1_valid_reg <= i0_valid_reg;
      y_valid_reg  <= mm_valid[0];
      f1_valid_reg <= y_valid_reg;
      f2_valid_reg <= f1_valid_reg;
      f3_valid_reg <= f2_valid_reg;
      f4_valid_reg <= f3_valid_reg;
      s_done_reg   <= f4_valid_reg && f4_last_reg;
    end
  end

  // I0 and I1
  always @(posedge clk) begin
    i0_step_reg  <= in_step;
    i0_first_reg <= in_first;
    i0_last_reg  <= in_last;
    i0_x_reg     <= in_data[in_slice*SLICE_BITS+:SLICE_BITS];
    i0_half_reg  <= half_reg[in_idx];
    i0_p_reg     <= p_reg[in_idx];

    i1_step_reg  <= i0_step_reg;
    i1_first_reg <= i0_first_reg;
    i1_last_reg  <= i0_last_reg;
    i1_pre_reg   <= pre_reg[i0_idx];
    i1_p_reg     <= p_reg[i0_idx];
    i1_mu_reg    <= mu_reg[i0_idx];
  end

  // step info along the multipliers
  always @(posedge clk) begin
    mm_step_reg[0] <= i1_step_reg;
    for (k = 1; k < MM_LAT; k = k + 1) begin
      mm_step_reg[k] <= mm_step_reg[k-1];
    end
    mm_first_reg <= {mm_first_reg[MM_LAT-2:0], i1_first_reg};
    mm_last_reg  <= {mm_last_reg[MM_LAT-2:0], i1_last_reg};
  end

  // Y, F1, F2, F3, F4 control
  always @(posedge clk) begin
    y_step_reg   <= mm_step_reg[MM_LAT-1];
    y_first_reg  <= mm_first_reg[MM_LAT-1];
    y_last_reg   <= mm_last_reg[MM_LAT-1];
    y_frac_reg   <= mm_step_reg[MM_LAT-1] < cfg_n;

    f1_idx_reg   <= y_idx;
    f1_first_reg <= y_first_reg;
    f1_last_reg  <= y_last_reg;
    f1_frac_reg  <= y_frac_reg;

    f2_idx_reg   <= f1_idx_reg;
    f2_first_reg <= f1_first_reg;
    f2_last_reg  <= f1_last_reg;
    f2_frac_reg  <= f1_frac_reg;

    f3_first_reg <= f2_first_reg;
    f3_last_reg  <= f2_last_reg;
    f3_frac_reg  <= f2_frac_reg;

    f4_first_reg <= f3_first_reg;
    f4_last_reg  <= f3_last_reg;
    f4_frac_reg  <= f3_frac_reg;
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [31:0] x = i0_x_reg[lane*32+:32];
      wire [31:0] x_half = x + i0_half_reg;
      wire [32:0] x_wrap = {1'b0, x} + {1'b0, i0_half_reg} - {1'b0, i0_p_reg};
      wire [31:0] u = raw ? x : (x_wrap[32] ? x_half : x_wrap[31:0]);

      // only the part of y F0 above bit 32 enters the term
      /* verilator lint_off UNUSEDSIGNAL */
      wire [63:0] prod0 = y_reg[lane*32+:32] * y_f0;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [63:0] prod1 = f1_y_reg[lane*32+:32] * f1_f1;
      wire [63:0] prod2 = f2_y_reg[lane*32+:32] * f2_f2;
      wire [63:0] sum01 = {32'd0, f2_high_reg[lane*32+:32]} + f2_prod_reg[lane*64+:64];
      wire [31:0] prod0_high = prod0[63:32];
      wire [63:0] term_high = {32'd0, f3_sum_reg[lane*64+32+:32]} + f3_prod_reg[lane*64+:64];

      wire [TERM_W-1:0] term = f4_term_reg[lane*TERM_W+:TERM_W];
      wire [FRAC_W-1:0] s_lo = s_lo_reg[lane*FRAC_W+:FRAC_W];
      wire [V_W-1:0] s_hi = s_hi_reg[lane*V_W+:V_W];
      wire [V_W-1:0] carry = {{(V_W - 1) {1'b0}}, s_carry_reg[lane]};
      wire [FRAC_W-1:0] base_lo = f4_first_reg ? {FRAC_W{1'b0}} : s_lo;
      wire [V_W-1:0] base_hi = f4_first_reg ? {V_W{1'b0}} : s_hi;
      wire [V_W-1:0] base_carry = f4_first_reg ? {V_W{1'b0}} : carry;
      wire [FRAC_W:0] lo_sum = {1'b0, base_lo} + {1'b0, term[FRAC_W-1:0]};
      // zero-extended views, cut to the bits each use needs
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TERM_W+V_W-1:0] term_ext = {{V_W{1'b0}}, term};
      wire [32+TAG_W-1:0] tag_ext = {32'd0, mm_tag[lane*TAG_W+:TAG_W]};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [V_W-1:0] term_int = ROTATION ? {V_W{1'b0}} : term_ext[FRAC_W+:V_W];
      wire [V_W-1:0] hi_sum = base_hi + term_int + base_carry;

      always @(posedge clk) begin
        i1_u_reg[lane*32+:32] <= u;
      end

      sm_modmul #(
          .TAG_W(TAG_W)
      ) u_pre (
          .clk      (clk),
          .rst_n    (mm_rst_n),
          .en       (1'b1),
          .in_valid (i1_valid_reg),
          .in_a     (i1_u_reg[lane*32+:32]),
          .in_b     (i1_pre_reg),
          .in_p     (i1_p_reg),
          .in_mu    (i1_mu_reg),
          .in_tag   (i1_u_reg[lane*32+:TAG_W]),
          .out_valid(mm_valid[lane]),
          .out_r    (mm_r[lane*32+:32]),
          .out_tag  (mm_tag[lane*TAG_W+:TAG_W])
      );

      // SCALE_A takes its inputs as they are
      always @(posedge clk) begin
        y_reg[lane*32+:32] <= raw ? tag_ext[31:0] : mm_r[lane*32+:32];
      end

      // term = floor(y F / 2^32) from three 32 x 32 products
      always @(posedge clk) begin
        f1_high_reg[lane*32+:32] <= prod0_high;
        f1_y_reg[lane*32+:32]    <= y_reg[lane*32+:32];

        f2_prod_reg[lane*64+:64] <= prod1;
        f2_high_reg[lane*32+:32] <= f1_high_reg[lane*32+:32];
        f2_y_reg[lane*32+:32]    <= f1_y_reg[lane*32+:32];

        f3_prod_reg[lane*64+:64] <= prod2;
        f3_sum_reg[lane*64+:64]  <= sum01;

        f4_term_reg[lane*TERM_W+:TERM_W] <= {term_high, f3_sum_reg[lane*64+:32]};
      end

      // S accumulates with the carry out of the fraction bits one cycle late
      always @(posedge clk) begin
        if (f4_valid_reg && f4_frac_reg) begin
          s_lo_reg[lane*FRAC_W+:FRAC_W] <= lo_sum[FRAC_W-1:0];
          s_carry_reg[lane]             <= lo_sum[FRAC_W];
          s_hi_reg[lane*V_W+:V_W]       <= hi_sum;
        end
      end

      assign v_next[lane*V_W+:V_W] = s_hi + carry + {{(V_W - 1) {1'b0}}, cfg_round && s_lo[FRAC_W-1]};
    end
  endgenerate

  sm_fifo #(
      .WIDTH     (LANES * V_W),
      .DEPTH_LOG2(VFIFO_LOG2)
  ) u_vfifo (
      .clk      (clk),
      .rst_n    (mm_rst_n),
      .in_valid (s_done_reg),
      .in_ready (vfifo_in_ready),
      .in_data  (v_next),
      .out_valid(v_valid),
      .out_ready(v_ready),
      .out_data (v_data),
      .count    (vfifo_count)
  );

  assign bus_valid = y_valid_reg;
  assign bus_step  = y_step_reg;
  assign bus_first = y_first_reg;
  assign bus_last  = y_last_reg;
  assign bus_y     = y_reg;

endmodule
