// Datapath of sm_mac. Operand words are popped from the port queues one step
// at a time and go through the pre-adds into 2*BUTTERFLIES lanes, each a
// 32x32 multiply. The lane products are summed without reduction in
// sm_mac_acc, and every finished sum is reduced once by one of the sm_mac_red
// groups and handed to sm_mac_out as a write.
module sm_mac_core #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter ROTATION = 0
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
    input [31:0] slots,
    input [31:0] p,
    input [31:0] mu,
    input [31:0] half_p,
    input [31:0] p_inv,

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

  // Groups of eight lanes. Two reducer groups cover the three results of a
  // TENSOR word within the two cycles its port accesses take.
  localparam LANE_GROUPS = 2 * BUTTERFLIES / WORD_COEFS;
  localparam RED_GROUPS = (LANE_GROUPS > 1) ? 2 : 1;
  localparam [1:0] TENSOR_PHASES = (LANE_GROUPS >= 3) ? 2'd1 : (LANE_GROUPS == 2) ? 2'd2 : 2'd3;
  localparam [1:0] KEYIP_PHASES = (LANE_GROUPS >= 2) ? 2'd1 : 2'd2;
  localparam SUM_W = 64;
  localparam WORD_SUM_W = WORD_COEFS * SUM_W;
  localparam TAG_W = WIDX_W + 2;
  localparam RED_W = COEF_W + 2;
  localparam SETUP_CYCLES = 3'd5;

  integer g;
  integer k;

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

  wire              en;
  wire              en_front;
  wire              acc_ready;
  wire              core_rst_n = rst_n && !flush;

  wire              op_tensor = (ROTATION == 0) && op == MAC_TENSOR;
  wire              op_keyip = op == MAC_KEYIP;
  wire              op_finish = op == MAC_FINISH;

  // ---------------------------------------------------------------------
  // fold constants t 2^62 mod p, from 2^62 mod p = -(p mu) mod 2^32
  reg  [       2:0] setup_reg;
  reg  [COEF_W-1:0] pmu_reg;
  reg  [COEF_W-1:0] fold_add_reg                                    [1:3];
  reg  [COEF_W-1:0] fold_sub_reg                                    [1:3];

  wire [COEF_W-1:0] pmu_next = p * mu;

  always @(posedge clk) begin
    if (!core_rst_n || start) begin
      setup_reg <= 3'd0;
    end else if (setup_reg != SETUP_CYCLES) begin
      setup_reg <= setup_reg + 3'd1;
    end
  end

  always @(posedge clk) begin
    pmu_reg         <= pmu_next;
    fold_add_reg[1] <= ~pmu_reg + 1'b1;
    fold_add_reg[2] <= mod_add(fold_add_reg[1], fold_add_reg[1], p);
    fold_add_reg[3] <= mod_add(fold_add_reg[1], fold_add_reg[2], p);
    for (k = 1; k <= 3; k = k + 1) begin
      fold_sub_reg[k] <= p - fold_add_reg[k];
    end
  end

  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire fold_ready = setup_reg == SETUP_CYCLES;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4*COEF_W-1:0] fold_add = {
    fold_add_reg[3], fold_add_reg[2], fold_add_reg[1], {COEF_W{1'b0}}
  };
  wire [4*COEF_W-1:0] fold_sub = {fold_sub_reg[3], fold_sub_reg[2], fold_sub_reg[1], p};

  // ---------------------------------------------------------------------
  // stage 0: pop one step of operands, once per phase
  reg step_reg;
  reg [1:0] phase_reg;
  reg [WIDX_W-1:0] word_reg;

  wire [3:0] need = step_reg ? need1 : need0;
  wire operands_ok = &(rsp_valid | ~need);
  wire [1:0] phases = op_tensor ? TENSOR_PHASES : op_keyip ? KEYIP_PHASES : 2'd1;
  wire last_phase = phase_reg == phases - 2'd1;
  wire last_step = step_reg || !two_steps;
  wire fire = en_front && run && operands_ok;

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

  // ---------------------------------------------------------------------
  // stage 1: pre-adds on the queue heads
  //   TENSOR  x0..x3 = a0, a1, b0, b1, x4 = a0 + a1, x5 = b0 + b1
  //   FINISH  x0 = acc + half_p, x1 = conv, x2 = cprime
  //   KEYIP   x0..x2 = ext, key0, key1, x3 = old accumulator word
  // Residues are below 2^31, so the Karatsuba sums fit 32 bits unreduced.
  reg              s1_valid_reg;
  reg              s1_step_reg;
  reg [       1:0] s1_phase_reg;
  reg              s1_lstep_reg;
  reg [WIDX_W-1:0] s1_word_reg;
  reg [WORD_W-1:0] s1_x_reg      [0:5];

  reg [WORD_W-1:0] s1_first_next;
  reg [WORD_W-1:0] s1_sum_a_next;
  reg [WORD_W-1:0] s1_sum_b_next;

  always @(*) begin
    for (k = 0; k < WORD_COEFS; k = k + 1) begin
      s1_sum_a_next[k*COEF_W+:COEF_W] =
          rsp_data[k*COEF_W+:COEF_W] + rsp_data[WORD_W+k*COEF_W+:COEF_W];
      s1_sum_b_next[k*COEF_W+:COEF_W] =
          rsp_data[2*WORD_W+k*COEF_W+:COEF_W] + rsp_data[3*WORD_W+k*COEF_W+:COEF_W];
      s1_first_next[k*COEF_W+:COEF_W] = op_finish ? mod_add(rsp_data[k*COEF_W+:COEF_W], half_p, p) :
          rsp_data[k*COEF_W+:COEF_W];
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (en_front) begin
      s1_valid_reg <= fire;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      s1_step_reg  <= step_reg;
      s1_phase_reg <= phase_reg;
      s1_lstep_reg <= last_step;
      s1_word_reg  <= word_reg;
      s1_x_reg[0]  <= s1_first_next;
      s1_x_reg[1]  <= rsp_data[WORD_W+:WORD_W];
      s1_x_reg[2]  <= rsp_data[2*WORD_W+:WORD_W];
      s1_x_reg[3]  <= rsp_data[3*WORD_W+:WORD_W];
      s1_x_reg[4]  <= s1_sum_a_next;
      s1_x_reg[5]  <= s1_sum_b_next;
    end
  end

  // ---------------------------------------------------------------------
  // stage 2: lane operands of this phase
  //   TENSOR  product j = phase * LANE_GROUPS + group: a0 b0 into c0,
  //           a1 b1 into c2, (a0 + a1)(b0 + b1) into c1
  //   KEYIP   ext key0 into acc0, ext key1 into acc1, and with four or more
  //           groups the second digit on groups 2 and 3
  //   FINISH  (acc + half_p - conv) p_inv into out, plus cprime
  reg [       WORD_W-1:0] w_next;
  reg [  LANE_GROUPS-1:0] lane_valid_next;
  reg [2*LANE_GROUPS-1:0] lane_target_next;
  reg [       WORD_W-1:0] lane_a_next      [0:LANE_GROUPS-1];
  reg [       WORD_W-1:0] lane_b_next      [0:LANE_GROUPS-1];
  reg [              2:0] close_next;
  reg [              2:0] add_target_next;
  reg [              3:0] product;
  reg                     key;
  reg                     lane_used;

  always @(*) begin
    for (k = 0; k < WORD_COEFS; k = k + 1) begin
      w_next[k*COEF_W+:COEF_W] = op_finish ?
          mod_sub(s1_x_reg[0][k*COEF_W+:COEF_W], s1_x_reg[1][k*COEF_W+:COEF_W], p) :
          s1_x_reg[0][k*COEF_W+:COEF_W];
    end

    for (g = 0; g < LANE_GROUPS; g = g + 1) begin
      product = {2'b00, s1_phase_reg} * LANE_GROUPS[3:0] + g[3:0];
      key = (LANE_GROUPS == 1) ? s1_phase_reg[0] : g[0];
      lane_used = (LANE_GROUPS < 4) ? g < 2 : (g < 2) ? !s1_step_reg : (g < 4) && s1_step_reg;
      lane_valid_next[g] = 1'b0;
      lane_target_next[2*g+:2] = 2'd0;
      lane_a_next[g] = s1_x_reg[0];
      lane_b_next[g] = s1_x_reg[2];
      if (op_tensor) begin
        lane_valid_next[g] = product < 4'd3;
        case (product[1:0])
          2'd0: begin
            lane_target_next[2*g+:2] = 2'd0;
            lane_a_next[g] = s1_x_reg[0];
            lane_b_next[g] = s1_x_reg[2];
          end
          2'd1: begin
            lane_target_next[2*g+:2] = 2'd2;
            lane_a_next[g] = s1_x_reg[1];
            lane_b_next[g] = s1_x_reg[3];
          end
          default: begin
            lane_target_next[2*g+:2] = 2'd1;
            lane_a_next[g] = s1_x_reg[4];
            lane_b_next[g] = s1_x_reg[5];
          end
        endcase
      end else if (op_keyip) begin
        lane_valid_next[g] = lane_used && (!s1_step_reg || two_digits);
        lane_target_next[2*g+:2] = {1'b0, key};
        lane_a_next[g] = s1_x_reg[0];
        lane_b_next[g] = key ? s1_x_reg[2] : s1_x_reg[1];
      end else begin
        lane_valid_next[g] = g == 0;
        lane_a_next[g] = w_next;
        lane_b_next[g] = {WORD_COEFS{p_inv}};
      end
    end

    // the beat that adds the last term of each sum closes it
    close_next = 3'b000;
    add_target_next = 3'b000;
    if (op_tensor) begin
      close_next[0] = s1_phase_reg == 2'd0;
      close_next[1] = s1_phase_reg == TENSOR_PHASES - 2'd1;
      close_next[2] = s1_phase_reg == ((LANE_GROUPS == 1) ? 2'd1 : 2'd0);
    end else if (op_keyip) begin
      close_next[0] = s1_lstep_reg && s1_phase_reg == 2'd0;
      close_next[1] = s1_lstep_reg && s1_phase_reg == KEYIP_PHASES - 2'd1;
      add_target_next[0] = acc_in && !s1_step_reg && s1_phase_reg == 2'd0;
      add_target_next[1] = acc_in && s1_step_reg && s1_phase_reg == 2'd0;
    end else begin
      close_next[0] = 1'b1;
      add_target_next[0] = 1'b1;
    end
  end

  reg                     op_valid_reg;
  reg                     op_fresh_reg;
  reg [              2:0] op_close_reg;
  reg [       WIDX_W-1:0] op_word_reg;
  reg [              2:0] op_add_target_reg;
  reg [       WORD_W-1:0] op_add_reg;
  reg [  LANE_GROUPS-1:0] op_lane_valid_reg;
  reg [2*LANE_GROUPS-1:0] op_lane_target_reg;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      op_valid_reg <= 1'b0;
    end else if (en_front) begin
      op_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (en_front && s1_valid_reg) begin
      op_fresh_reg       <= !s1_step_reg && s1_phase_reg == 2'd0;
      op_close_reg       <= close_next;
      op_word_reg        <= s1_word_reg;
      op_add_target_reg  <= add_target_next;
      op_add_reg         <= op_finish ? s1_x_reg[2] : s1_x_reg[3];
      op_lane_valid_reg  <= lane_valid_next;
      op_lane_target_reg <= lane_target_next;
    end
  end

  // ---------------------------------------------------------------------
  // stage 3: lane products
  reg                     m_valid_reg;
  reg                     m_fresh_reg;
  reg [              2:0] m_close_reg;
  reg [       WIDX_W-1:0] m_word_reg;
  reg [              2:0] m_add_target_reg;
  reg [       WORD_W-1:0] m_add_reg;
  reg [  LANE_GROUPS-1:0] m_lane_valid_reg;
  reg [2*LANE_GROUPS-1:0] m_lane_target_reg;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      m_valid_reg <= 1'b0;
    end else if (en_front) begin
      m_valid_reg <= op_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (en_front && op_valid_reg) begin
      m_fresh_reg       <= op_fresh_reg;
      m_close_reg       <= op_close_reg;
      m_word_reg        <= op_word_reg;
      m_add_target_reg  <= op_add_target_reg;
      m_add_reg         <= op_add_reg;
      m_lane_valid_reg  <= op_lane_valid_reg;
      m_lane_target_reg <= op_lane_target_reg;
    end
  end

  // operands are registered at the end of stage 2, products at the end of 3
  wire [LANE_GROUPS*WORD_SUM_W-1:0] m_products;

  genvar gg;

  generate
    for (gg = 0; gg < LANE_GROUPS; gg = gg + 1) begin : g_lanes
      sm_mac_lanes u_lanes (
          .clk          (clk),
          .load_operands(en_front && s1_valid_reg && lane_valid_next[gg]),
          .a            (lane_a_next[gg]),
          .b            (lane_b_next[gg]),
          .load_product (en_front && op_valid_reg && op_lane_valid_reg[gg]),
          .product      (m_products[gg*WORD_SUM_W+:WORD_SUM_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------
  // stage 4: lazy sums, closed words wait for a reducer

  // A beat enters the sums only once every pending word leaves in this cycle,
  // so a sum is never overwritten before its reducer has taken it.
  assign en_front = en && (!m_valid_reg || acc_ready);

  wire [           RED_GROUPS-1:0] red_valid;
  wire [RED_GROUPS*WORD_SUM_W-1:0] red_x;
  wire [     RED_GROUPS*TAG_W-1:0] red_tag;

  sm_mac_acc #(
      .LANE_GROUPS(LANE_GROUPS),
      .RED_GROUPS (RED_GROUPS),
      .WIDX_W     (WIDX_W)
  ) u_acc (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .en            (en),
      .in_take       (en_front && m_valid_reg),
      .in_ready      (acc_ready),
      .in_tensor     (op_tensor),
      .in_fresh      (m_fresh_reg),
      .in_close      (m_close_reg),
      .in_word       (m_word_reg),
      .in_lane_valid (m_lane_valid_reg),
      .in_lane_target(m_lane_target_reg),
      .in_product    (m_products),
      .in_add_target (m_add_target_reg),
      .in_add        (m_add_reg),
      .red_valid     (red_valid),
      .red_x         (red_x),
      .red_tag       (red_tag)
  );

  // ---------------------------------------------------------------------
  // stages 5 to 8: one reduction per result word
  wire [RED_GROUPS-1:0] out_valid;
  wire [RED_GROUPS*WORD_W-1:0] out_data;
  wire [RED_GROUPS*TAG_W-1:0] out_tag;

  genvar gr;

  generate
    for (gr = 0; gr < RED_GROUPS; gr = gr + 1) begin : g_red
      sm_mac_red #(
          .TAG_W(TAG_W)
      ) u_red (
          .clk      (clk),
          .rst_n    (core_rst_n),
          .en       (en),
          .in_valid (red_valid[gr]),
          .in_x     (red_x[gr*WORD_SUM_W+:WORD_SUM_W]),
          .in_tag   (red_tag[gr*TAG_W+:TAG_W]),
          .p        (p),
          .mu       (mu),
          .fold_add (fold_add),
          .fold_sub (fold_sub),
          .out_valid(out_valid[gr]),
          .out_r    (out_data[gr*WORD_W+:WORD_W]),
          .out_tag  (out_tag[gr*TAG_W+:TAG_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------
  // stage 9: output buffer
  sm_mac_out #(
      .LOGN_MAX  (LOGN_MAX),
      .RED_GROUPS(RED_GROUPS)
  ) u_out (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .op      (op),
      .acc_in  (acc_in),
      .slots   (slots),
      .in_valid(out_valid),
      .in_data (out_data),
      .in_tag  (out_tag),
      .en      (en),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_slot (wr_slot),
      .wr_word (wr_word),
      .wr_data (wr_data)
  );

endmodule
