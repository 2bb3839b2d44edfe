// Datapath of sm_mac. Operand words are popped from the port queues one step
// at a time, pass through pre-add or raw-product stages, share the modular
// multiplier groups in phases, and leave as up to three write words. One
// enable advances every stage. It drops only when a finished word meets an
// output buffer that still holds writes the port queues cannot take.
module sm_mac_core #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16
) (
    input clk,
    input rst_n,
    input flush,

    // pass configuration, stable while the pass runs
    input        run,
    input        start,
    input [ 1:0] op,
    input        acc_in,
    input        two_digits,
    input        two_steps,
    input [ 3:0] need0,
    input [ 3:0] need1,
    // nibbles 4 and 5 name read slots only
    /* verilator lint_off UNUSEDSIGNAL */
    input [31:0] slots,
    /* verilator lint_on UNUSEDSIGNAL */
    input [31:0] p,
    input [31:0] mu,
    input [31:0] half_p,
    input [31:0] p_inv,
    input [31:0] c32,
    input [33:0] p2,
    input [33:0] p3,

    // operands from the port queues
    input  [      3:0] rsp_valid,
    input  [4*256-1:0] rsp_data,
    output [      3:0] rsp_pop,

    // results into the port write queues
    output [               3:0] wr_valid,
    input  [               3:0] wr_ready,
    output [           4*4-1:0] wr_slot,
    output [4*(LOGN_MAX-3)-1:0] wr_word,
    output [         4*256-1:0] wr_data
);

  // The shared definitions carry constants and helpers this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // Multiplier groups of eight lanes. TENSOR needs three word products, so a
  // fourth group would never be busy.
  localparam MUL_GROUPS = (NTT_LANES > 3) ? 3 : NTT_LANES;
  localparam RAW_GROUPS = (NTT_LANES > 2) ? 2 : NTT_LANES;
  localparam [1:0] TENSOR_PHASES = (MUL_GROUPS == 3) ? 2'd1 : (MUL_GROUPS == 2) ? 2'd2 : 2'd3;
  localparam [1:0] KEYIP_PHASES = (RAW_GROUPS == 2) ? 2'd1 : 2'd2;
  localparam [1:0] RAW_STRIDE = (RAW_GROUPS == 2) ? 2'd2 : 2'd1;
  localparam [2:0] MUL_STRIDE = (MUL_GROUPS == 3) ? 3'd3 : (MUL_GROUPS == 2) ? 3'd2 : 3'd1;
  localparam PORTS = 4;
  localparam WRITES = 3;
  localparam TAG_W = 2;
  localparam SUM_W = 64;
  // multiplier operand register, four multiplier stages and the collect register
  localparam SIDE_STAGES = 6;
  localparam RED_W = COEF_W + 2;

  integer g;
  integer k;
  integer q;
  integer s;

  // modular helpers on one coefficient
  function automatic [COEF_W-1:0] mod_add;
    input [COEF_W-1:0] a;
    input [COEF_W-1:0] b;
    input [COEF_W-1:0] m;
    reg [COEF_W-1:0] sum;
    reg [ RED_W-1:0] less;
    begin
      sum = a + b;
      less = {2'b00, a} + {2'b00, b} - {2'b00, m};
      mod_add = less[RED_W-1] ? sum[COEF_W-1:0] : less[COEF_W-1:0];
    end
  endfunction

  function automatic [COEF_W-1:0] mod_sub;
    input [COEF_W-1:0] a;
    input [COEF_W-1:0] b;
    input [COEF_W-1:0] m;
    reg [ RED_W-1:0] diff;
    reg [COEF_W-1:0] more;
    begin
      diff = {2'b00, a} - {2'b00, b};
      more = a - b + m;
      mod_sub = diff[RED_W-1] ? more[COEF_W-1:0] : diff[COEF_W-1:0];
    end
  endfunction

  // x below 2^32 < 4p: subtract p, 2p or 3p
  function automatic [COEF_W-1:0] reduce4;
    input [COEF_W-1:0] x;
    input [COEF_W-1:0] m;
    input [RED_W-1:0] m2;
    input [RED_W-1:0] m3;
    reg [RED_W-1:0] d1;
    reg [RED_W-1:0] d2;
    reg [RED_W-1:0] d3;
    begin
      d1 = {2'b00, x} - {2'b00, m};
      d2 = {2'b00, x} - m2;
      d3 = {2'b00, x} - m3;
      reduce4 = !d3[RED_W-1] ? d3[COEF_W-1:0] :
                !d2[RED_W-1] ? d2[COEF_W-1:0] :
                !d1[RED_W-1] ? d1[COEF_W-1:0] : x;
    end
  endfunction

  wire              en;
  wire              core_rst_n = rst_n && !flush;

  wire              op_tensor = op == MAC_TENSOR;
  wire              op_keyip = op == MAC_KEYIP;
  wire              op_finish = op == MAC_FINISH;

  // ---------------------------------------------------------------------
  // stage 0: pop one step of operands, once per phase
  reg               step_reg;
  reg  [       1:0] phase_reg;
  reg  [WIDX_W-1:0] word_reg;

  wire [       3:0] need = step_reg ? need1 : need0;
  wire              operands_ok = &(rsp_valid | ~need);
  wire [       1:0] phases = op_tensor ? TENSOR_PHASES : op_keyip ? KEYIP_PHASES : 2'd1;
  wire              last_phase = phase_reg == phases - 2'd1;
  wire              last_step = step_reg || !two_steps;
  wire              fire = en && run && operands_ok;

  assign rsp_pop = (fire && last_phase) ? need : 4'b0000;

  always @(posedge clk) begin
    if (!core_rst_n || start) begin
      step_reg  <= 1'b0;
      phase_reg <= 2'd0;
      word_reg  <= {WIDX_W{1'b0}};
    end else if (fire) begin
      if (!last_phase) begin
        phase_reg <= phase_reg + 2'd1;
      end else begin
        phase_reg <= 2'd0;
        step_reg  <= !last_step;
        if (last_step) begin
          word_reg <= word_reg + 1'b1;
        end
      end
    end
  end

  reg              b0_valid_reg;
  reg              b0_step_reg;
  reg [       1:0] b0_phase_reg;
  reg              b0_last_reg;
  reg              b0_lstep_reg;
  reg [WIDX_W-1:0] b0_word_reg;
  reg [WORD_W-1:0] b0_data_reg  [0:PORTS-1];

  always @(posedge clk) begin
    if (!core_rst_n) begin
      b0_valid_reg <= 1'b0;
    end else if (en) begin
      b0_valid_reg <= fire;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      b0_step_reg  <= step_reg;
      b0_phase_reg <= phase_reg;
      b0_last_reg  <= last_phase && last_step;
      b0_lstep_reg <= last_step;
      b0_word_reg  <= word_reg;
      for (q = 0; q < PORTS; q = q + 1) begin
        b0_data_reg[q] <= rsp_data[q*WORD_W+:WORD_W];
      end
    end
  end

  // ---------------------------------------------------------------------
  // stage 1: pre-adds and raw products
  //   TENSOR  x0..x3 = a0, a1, b0, b1, x4 = a0 + a1, x5 = b0 + b1
  //   FINISH  x0 = acc + half_p, x1 = conv, x2 = cprime
  //   KEYIP   x3 = old accumulator word of this step, products in prod
  reg                        s1_valid_reg;
  reg                        s1_step_reg;
  reg [                 1:0] s1_phase_reg;
  reg                        s1_last_reg;
  reg                        s1_lstep_reg;
  reg [          WIDX_W-1:0] s1_word_reg;
  reg [          WORD_W-1:0] s1_x_reg           [           0:5];
  reg [      RAW_GROUPS-1:0] s1_prod_valid_reg;
  reg [WORD_COEFS*SUM_W-1:0] s1_prod_reg        [0:RAW_GROUPS-1];

  reg [          WORD_W-1:0] s1_first_next;
  reg [          WORD_W-1:0] s1_sum_a_next;
  reg [          WORD_W-1:0] s1_sum_b_next;
  reg [WORD_COEFS*SUM_W-1:0] s1_prod_next       [0:RAW_GROUPS-1];
  reg [      RAW_GROUPS-1:0] s1_prod_valid_next;
  reg [                 1:0] raw_index;

  always @(*) begin
    for (k = 0; k < WORD_COEFS; k = k + 1) begin
      s1_sum_a_next[k*COEF_W+:COEF_W] =
          mod_add(b0_data_reg[0][k*COEF_W+:COEF_W], b0_data_reg[1][k*COEF_W+:COEF_W], p);
      s1_sum_b_next[k*COEF_W+:COEF_W] =
          mod_add(b0_data_reg[2][k*COEF_W+:COEF_W], b0_data_reg[3][k*COEF_W+:COEF_W], p);
      s1_first_next[k*COEF_W+:COEF_W] = op_finish ?
          mod_add(b0_data_reg[0][k*COEF_W+:COEF_W], half_p, p) : b0_data_reg[0][k*COEF_W+:COEF_W];
    end

    for (g = 0; g < RAW_GROUPS; g = g + 1) begin
      raw_index = b0_phase_reg * RAW_STRIDE + g[1:0];
      s1_prod_valid_next[g] = raw_index < 2'd2 && (!b0_step_reg || two_digits);
      for (k = 0; k < WORD_COEFS; k = k + 1) begin
        s1_prod_next[g][k*SUM_W+:SUM_W] =
            {32'd0, b0_data_reg[0][k*COEF_W+:COEF_W]} *
            {32'd0, (raw_index[0] ? b0_data_reg[2][k*COEF_W+:COEF_W] :
                                    b0_data_reg[1][k*COEF_W+:COEF_W])};
      end
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (en) begin
      s1_valid_reg <= b0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (en && b0_valid_reg) begin
      s1_step_reg  <= b0_step_reg;
      s1_phase_reg <= b0_phase_reg;
      s1_last_reg  <= b0_last_reg;
      s1_lstep_reg <= b0_lstep_reg;
      s1_word_reg  <= b0_word_reg;
      s1_x_reg[0]  <= s1_first_next;
      s1_x_reg[1]  <= b0_data_reg[1];
      s1_x_reg[2]  <= b0_data_reg[2];
      s1_x_reg[3]  <= b0_data_reg[3];
      s1_x_reg[4]  <= s1_sum_a_next;
      s1_x_reg[5]  <= s1_sum_b_next;
    end
    if (en && b0_valid_reg && op_keyip) begin
      s1_prod_valid_reg <= s1_prod_valid_next;
      for (g = 0; g < RAW_GROUPS; g = g + 1) begin
        s1_prod_reg[g] <= s1_prod_next[g];
      end
    end
  end

  // ---------------------------------------------------------------------
  // stage 2: FINISH subtracts conv, KEYIP accumulates the wide sums
  //   The sums are state: the first step of a word starts them afresh.
  reg                        s2_valid_reg;
  reg [                 1:0] s2_phase_reg;
  reg                        s2_last_reg;
  reg                        s2_lstep_reg;
  reg [          WIDX_W-1:0] s2_word_reg;
  reg [          WORD_W-1:0] s2_x_reg      [0:5];
  reg [WORD_COEFS*SUM_W-1:0] sum_reg       [0:1];

  reg [          WORD_W-1:0] s2_first_next;
  reg [WORD_COEFS*SUM_W-1:0] sum_next      [0:1];
  reg [                 1:0] sum_touch;
  reg [                 1:0] sum_phase;
  reg [           SUM_W-1:0] sum_base;
  reg [           SUM_W-1:0] sum_prod;
  reg [           SUM_W-1:0] sum_acc;

  always @(*) begin
    for (k = 0; k < WORD_COEFS; k = k + 1) begin
      s2_first_next[k*COEF_W+:COEF_W] = op_finish ?
          mod_sub(s1_x_reg[0][k*COEF_W+:COEF_W], s1_x_reg[1][k*COEF_W+:COEF_W], p) :
          s1_x_reg[0][k*COEF_W+:COEF_W];
    end

    for (s = 0; s < 2; s = s + 1) begin
      sum_phase = (RAW_GROUPS == 1 && s == 1) ? 2'd1 : 2'd0;
      sum_touch[s] = s1_valid_reg && op_keyip && s1_phase_reg == sum_phase;
      for (k = 0; k < WORD_COEFS; k = k + 1) begin
        sum_base = s1_step_reg ? sum_reg[s][k*SUM_W+:SUM_W] : {SUM_W{1'b0}};
        sum_prod = s1_prod_valid_reg[s % RAW_GROUPS] ?
                   s1_prod_reg[s % RAW_GROUPS][k*SUM_W+:SUM_W] : {SUM_W{1'b0}};
        sum_acc = (acc_in && s1_step_reg == s[0]) ?
                  {32'd0, s1_x_reg[3][k*COEF_W+:COEF_W]} : {SUM_W{1'b0}};
        sum_next[s][k*SUM_W+:SUM_W] = sum_base + sum_prod + sum_acc;
      end
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      s2_valid_reg <= 1'b0;
    end else if (en) begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (en && s1_valid_reg) begin
      s2_phase_reg <= s1_phase_reg;
      s2_last_reg  <= s1_last_reg;
      s2_lstep_reg <= s1_lstep_reg;
      s2_word_reg  <= s1_word_reg;
      s2_x_reg[0]  <= s2_first_next;
      for (k = 1; k < 6; k = k + 1) begin
        s2_x_reg[k] <= s1_x_reg[k];
      end
    end
    for (s = 0; s < 2; s = s + 1) begin
      if (en && sum_touch[s]) begin
        sum_reg[s] <= sum_next[s];
      end
    end
  end

  // ---------------------------------------------------------------------
  // stage 3: fold the wide sums, pick the multiplier operands of this phase
  //   product j of a phase runs on group j - phase * MUL_GROUPS
  //   TENSOR  j0 = a0 b0, j1 = a1 b1, j2 = (a0 + a1)(b0 + b1)
  //   FINISH  j0 = (acc + half_p - conv) p_inv
  //   KEYIP   jm = (sum_m >> 32) (2^32 mod p), once per word
  reg [    WORD_W-1:0] fold_hi        [           0:1];
  reg [    WORD_W-1:0] fold_lo        [           0:1];
  reg [    WORD_W-1:0] mul_a_next     [0:MUL_GROUPS-1];
  reg [    WORD_W-1:0] mul_b_next     [0:MUL_GROUPS-1];
  reg [MUL_GROUPS-1:0] mul_valid_next;
  reg [     TAG_W-1:0] mul_tag_next   [0:MUL_GROUPS-1];
  reg [           2:0] product;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      for (k = 0; k < WORD_COEFS; k = k + 1) begin
        fold_hi[s][k*COEF_W+:COEF_W] = reduce4(sum_reg[s][k*SUM_W+COEF_W+:COEF_W], p, p2, p3);
        fold_lo[s][k*COEF_W+:COEF_W] = reduce4(sum_reg[s][k*SUM_W+:COEF_W], p, p2, p3);
      end
    end

    for (g = 0; g < MUL_GROUPS; g = g + 1) begin
      product = {1'b0, s2_phase_reg} * MUL_STRIDE + g[2:0];
      mul_tag_next[g] = product[TAG_W-1:0];
      mul_a_next[g] = s2_x_reg[0];
      mul_b_next[g] = s2_x_reg[2];
      mul_valid_next[g] = 1'b0;
      if (op_tensor) begin
        mul_valid_next[g] = product < 3'd3;
        case (product[TAG_W-1:0])
          2'd0: begin
            mul_a_next[g] = s2_x_reg[0];
            mul_b_next[g] = s2_x_reg[2];
          end
          2'd1: begin
            mul_a_next[g] = s2_x_reg[1];
            mul_b_next[g] = s2_x_reg[3];
          end
          default: begin
            mul_a_next[g] = s2_x_reg[4];
            mul_b_next[g] = s2_x_reg[5];
          end
        endcase
      end else if (op_finish) begin
        mul_valid_next[g] = product == 3'd0;
        mul_a_next[g] = s2_x_reg[0];
        mul_b_next[g] = {WORD_COEFS{p_inv}};
      end else begin
        mul_valid_next[g] = s2_lstep_reg && product < 3'd2;
        mul_a_next[g] = product[0] ? fold_hi[1] : fold_hi[0];
        mul_b_next[g] = {WORD_COEFS{c32}};
      end
    end
  end

  reg [MUL_GROUPS-1:0] mul_valid_reg;
  reg [TAG_W-1:0] mul_tag_reg[0:MUL_GROUPS-1];
  reg [WORD_W-1:0] mul_a_reg[0:MUL_GROUPS-1];
  reg [WORD_W-1:0] mul_b_reg[0:MUL_GROUPS-1];

  always @(posedge clk) begin
    if (!core_rst_n) begin
      mul_valid_reg <= {MUL_GROUPS{1'b0}};
    end else if (en) begin
      mul_valid_reg <= s2_valid_reg ? mul_valid_next : {MUL_GROUPS{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (g = 0; g < MUL_GROUPS; g = g + 1) begin
      if (en && s2_valid_reg && mul_valid_next[g]) begin
        mul_tag_reg[g] <= mul_tag_next[g];
        mul_a_reg[g]   <= mul_a_next[g];
        mul_b_reg[g]   <= mul_b_next[g];
      end
    end
  end

  // side data beside the multipliers: FINISH cprime, KEYIP low folds
  reg              side_valid_reg[1:SIDE_STAGES];
  reg              side_last_reg [1:SIDE_STAGES];
  reg [WIDX_W-1:0] side_word_reg [1:SIDE_STAGES];
  reg [WORD_W-1:0] side_a_reg    [1:SIDE_STAGES];
  reg [WORD_W-1:0] side_b_reg    [1:SIDE_STAGES];

  always @(posedge clk) begin
    for (s = 1; s <= SIDE_STAGES; s = s + 1) begin
      if (!core_rst_n) begin
        side_valid_reg[s] <= 1'b0;
      end else if (en) begin
        side_valid_reg[s] <= (s == 1) ? s2_valid_reg : side_valid_reg[s-1];
      end
    end
  end

  always @(posedge clk) begin
    if (en) begin
      side_last_reg[1] <= s2_valid_reg && s2_last_reg;
      side_word_reg[1] <= s2_word_reg;
      side_a_reg[1]    <= op_finish ? s2_x_reg[2] : fold_lo[0];
      side_b_reg[1]    <= fold_lo[1];
      for (s = 2; s <= SIDE_STAGES; s = s + 1) begin
        side_last_reg[s] <= side_last_reg[s-1];
        side_word_reg[s] <= side_word_reg[s-1];
        side_a_reg[s]    <= side_a_reg[s-1];
        side_b_reg[s]    <= side_b_reg[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------
  // modular multiplier groups
  wire [       MUL_GROUPS-1:0] mm_valid;
  wire [MUL_GROUPS*WORD_W-1:0] mm_r;
  wire [ MUL_GROUPS*TAG_W-1:0] mm_tag;

  genvar gg;
  genvar gk;

  generate
    for (gg = 0; gg < MUL_GROUPS; gg = gg + 1) begin : g_group
      for (gk = 0; gk < WORD_COEFS; gk = gk + 1) begin : g_lane
        wire             lane_valid;
        wire [TAG_W-1:0] lane_tag;

        sm_modmul #(
            .TAG_W(TAG_W)
        ) u_modmul (
            .clk      (clk),
            .rst_n    (core_rst_n),
            .en       (en),
            .in_valid (mul_valid_reg[gg]),
            .in_a     (mul_a_reg[gg][gk*COEF_W+:COEF_W]),
            .in_b     (mul_b_reg[gg][gk*COEF_W+:COEF_W]),
            .in_p     (p),
            .in_mu    (mu),
            .in_tag   (mul_tag_reg[gg]),
            .out_valid(lane_valid),
            .out_r    (mm_r[gg*WORD_W+gk*COEF_W+:COEF_W]),
            .out_tag  (lane_tag)
        );

        // every lane of a group carries the same valid and tag, so lane 0
        // speaks for the group and the copies of the others are left open
        if (gk == 0) begin : g_tag
          assign mm_valid[gg] = lane_valid;
          assign mm_tag[gg*TAG_W+:TAG_W] = lane_tag;
        end else begin : g_tag_unused
          /* verilator lint_off UNUSEDSIGNAL */
          wire [TAG_W:0] unused_tag = {lane_valid, lane_tag};
          /* verilator lint_on UNUSEDSIGNAL */
        end
      end
    end
  endgenerate

  // collect the products of a word
  reg [WORD_W-1:0] prod_reg[0:2];

  always @(posedge clk) begin
    if (en) begin
      for (k = 0; k < 3; k = k + 1) begin
        for (g = 0; g < MUL_GROUPS; g = g + 1) begin
          if (mm_valid[g] && mm_tag[g*TAG_W+:TAG_W] == k[TAG_W-1:0]) begin
            prod_reg[k] <= mm_r[g*WORD_W+:WORD_W];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // post stage 1
  //   TENSOR  q0 = c0, q1 = x - c0, q2 = c2
  //   FINISH  q0 = product + cprime
  //   KEYIP   q0, q1 = product + low fold
  wire              post_valid = side_valid_reg[SIDE_STAGES] && side_last_reg[SIDE_STAGES];
  reg  [WORD_W-1:0] q0_next;
  reg  [WORD_W-1:0] q1_next;

  always @(*) begin
    for (k = 0; k < WORD_COEFS; k = k + 1) begin
      q0_next[k*COEF_W+:COEF_W] = op_tensor ? prod_reg[0][k*COEF_W+:COEF_W] :
          mod_add(prod_reg[0][k*COEF_W+:COEF_W], side_a_reg[SIDE_STAGES][k*COEF_W+:COEF_W], p);
      q1_next[k*COEF_W+:COEF_W] = op_tensor ?
          mod_sub(prod_reg[2][k*COEF_W+:COEF_W], prod_reg[0][k*COEF_W+:COEF_W], p) :
          mod_add(prod_reg[1][k*COEF_W+:COEF_W], side_b_reg[SIDE_STAGES][k*COEF_W+:COEF_W], p);
    end
  end

  reg              p1_valid_reg;
  reg [WIDX_W-1:0] p1_word_reg;
  reg [WORD_W-1:0] p1_q_reg     [0:2];

  always @(posedge clk) begin
    if (!core_rst_n) begin
      p1_valid_reg <= 1'b0;
    end else if (en) begin
      p1_valid_reg <= post_valid;
    end
  end

  always @(posedge clk) begin
    if (en && post_valid) begin
      p1_word_reg <= side_word_reg[SIDE_STAGES];
      p1_q_reg[0] <= q0_next;
      p1_q_reg[1] <= q1_next;
      p1_q_reg[2] <= prod_reg[1];
    end
  end

  // ---------------------------------------------------------------------
  // post stage 2 into the output buffer
  //   TENSOR  c0 to port 0, c1 = q1 - c2 to port 1, c2 to port 2
  //   FINISH  out to port 3
  //   KEYIP   acc0 and acc1 to port 3, or with acc_in to ports 0 and 1 on
  //           even words and 2 and 3 on odd ones, to balance the reads
  reg [WORD_W-1:0] c1_next;
  reg [WRITES-1:0] out_pend_next;
  reg [       1:0] out_port_next [0:WRITES-1];
  reg [SLOT_W-1:0] out_slot_next [0:WRITES-1];

  always @(*) begin
    for (k = 0; k < WORD_COEFS; k = k + 1) begin
      c1_next[k*COEF_W+:COEF_W] =
          mod_sub(p1_q_reg[1][k*COEF_W+:COEF_W], p1_q_reg[2][k*COEF_W+:COEF_W], p);
    end

    out_pend_next = op_tensor ? 3'b111 : op_keyip ? 3'b011 : 3'b001;
    out_port_next[2] = 2'd2;
    out_slot_next[2] = slots[2*SLOT_W+:SLOT_W];
    if (op_tensor) begin
      out_port_next[0] = 2'd0;
      out_port_next[1] = 2'd1;
      out_slot_next[0] = slots[4*SLOT_W+:SLOT_W];
      out_slot_next[1] = slots[5*SLOT_W+:SLOT_W];
      out_slot_next[2] = slots[6*SLOT_W+:SLOT_W];
    end else if (op_finish) begin
      out_port_next[0] = 2'd3;
      out_port_next[1] = 2'd3;
      out_slot_next[0] = slots[3*SLOT_W+:SLOT_W];
      out_slot_next[1] = slots[3*SLOT_W+:SLOT_W];
    end else begin
      out_port_next[0] = !acc_in ? 2'd3 : p1_word_reg[0] ? 2'd2 : 2'd0;
      out_port_next[1] = !acc_in ? 2'd3 : p1_word_reg[0] ? 2'd3 : 2'd1;
      out_slot_next[0] = slots[6*SLOT_W+:SLOT_W];
      out_slot_next[1] = slots[7*SLOT_W+:SLOT_W];
    end
  end

  reg [WRITES-1:0] out_pend_reg;
  reg [       1:0] out_port_reg [0:WRITES-1];
  reg [SLOT_W-1:0] out_slot_reg [0:WRITES-1];
  reg [WORD_W-1:0] out_data_reg [0:WRITES-1];
  reg [WIDX_W-1:0] out_word_reg;

  // one write per port and cycle, lowest write first
  reg [WRITES-1:0] out_take;
  reg [ PORTS-1:0] port_used;
  reg [ PORTS-1:0] port_valid;
  reg [SLOT_W-1:0] port_slot    [ 0:PORTS-1];
  reg [WORD_W-1:0] port_data    [ 0:PORTS-1];

  always @(*) begin
    out_take   = {WRITES{1'b0}};
    port_used  = {PORTS{1'b0}};
    port_valid = {PORTS{1'b0}};
    for (q = 0; q < PORTS; q = q + 1) begin
      port_slot[q] = {SLOT_W{1'b0}};
      port_data[q] = {WORD_W{1'b0}};
    end
    for (k = 0; k < WRITES; k = k + 1) begin
      for (q = 0; q < PORTS; q = q + 1) begin
        if (out_pend_reg[k] && out_port_reg[k] == q[1:0] && !port_used[q]) begin
          port_used[q]  = 1'b1;
          port_valid[q] = 1'b1;
          port_slot[q]  = out_slot_reg[k];
          port_data[q]  = out_data_reg[k];
          out_take[k]   = wr_ready[q];
        end
      end
    end
  end

  // The pipeline only stops when a finished word meets an output buffer that
  // still holds writes after this cycle. A KEYIP word with both writes on port
  // 3 drains over two cycles while the next word is still being formed.
  wire out_drain = (out_pend_reg & ~out_take) == {WRITES{1'b0}};

  assign en = out_drain || !p1_valid_reg;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      out_pend_reg <= {WRITES{1'b0}};
    end else if (out_drain) begin
      out_pend_reg <= p1_valid_reg ? out_pend_next : {WRITES{1'b0}};
    end else begin
      out_pend_reg <= out_pend_reg & ~out_take;
    end
  end

  always @(posedge clk) begin
    if (out_drain && p1_valid_reg) begin
      out_word_reg    <= p1_word_reg;
      out_data_reg[0] <= p1_q_reg[0];
      out_data_reg[1] <= op_tensor ? c1_next : p1_q_reg[1];
      out_data_reg[2] <= p1_q_reg[2];
      for (k = 0; k < WRITES; k = k + 1) begin
        out_port_reg[k] <= out_port_next[k];
        out_slot_reg[k] <= out_slot_next[k];
      end
    end
  end

  genvar gq;

  generate
    for (gq = 0; gq < PORTS; gq = gq + 1) begin : g_out
      assign wr_valid[gq] = port_valid[gq];
      assign wr_slot[gq*SLOT_W+:SLOT_W] = port_slot[gq];
      assign wr_word[gq*WIDX_W+:WIDX_W] = out_word_reg;
      assign wr_data[gq*WORD_W+:WORD_W] = port_data[gq];
    end
  endgenerate

endmodule
