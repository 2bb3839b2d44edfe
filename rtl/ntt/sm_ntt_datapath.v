// Butterfly array of the NTT. Read words are registered, routed to the
// butterflies by the stage geometry, and the results routed back into words.
// A pair stage with one lane takes the two words of a pair in consecutive
// cycles, so the four butterflies work on coefficients 0-3 and then 4-7 and
// the two result words leave two cycles later than in the other stages. In a
// fused transfer every word passes the butterflies twice: the results of the
// first stage come back to the inputs five cycles later, in the odd cycles
// that the half-rate reads leave free.
module sm_ntt_datapath #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // kept with the common unit parameter list that sm_defs.vh expects
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input clk,
    input rst_n,

    // stage configuration, stable from the first read to the last write
    input        gs,
    input        fused,
    input        const_twiddle,
    input        scale,
    input        pair,
    input        l1pair,
    input [ 1:0] tcode,
    input [ 1:0] tcode_second,
    input [31:0] p,
    input [31:0] mu,
    input [31:0] const_value,

    // read side
    input                         rd_fire,
    input                         rd_half,
    input [BUTTERFLIES/4*256-1:0] rd_data,

    // twiddle generator
    input  [BUTTERFLIES*32-1:0] gen_value,
    output [BUTTERFLIES*32-1:0] gen_top,

    output [BUTTERFLIES/4*256-1:0] wr_data
);

  // the shared definitions are included whole, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam UNITS = BUTTERFLIES;
  localparam IN_LAT = SPAD_RD_LAT + 1;
  localparam BF_LAT = 5;

  // read tags at the input register
  reg [IN_LAT-1:0] fire_pipe_reg;
  reg [IN_LAT-1:0] half_pipe_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      fire_pipe_reg <= {IN_LAT{1'b0}};
      half_pipe_reg <= {IN_LAT{1'b0}};
    end else begin
      fire_pipe_reg <= {fire_pipe_reg[IN_LAT-2:0], rd_fire};
      half_pipe_reg <= {half_pipe_reg[IN_LAT-2:0], rd_half};
    end
  end

  wire in_second = fire_pipe_reg[IN_LAT-1] && half_pipe_reg[IN_LAT-1];

  // input words
  reg [WORD_W-1:0] in_reg[0:NTT_LANES-1];
  integer lane_index;
  always @(posedge clk) begin
    for (lane_index = 0; lane_index < NTT_LANES; lane_index = lane_index + 1) begin
      in_reg[lane_index] <= rd_data[lane_index*WORD_W+:WORD_W];
    end
  end

  // single-lane pair holds, left unused by the wider builds
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WORD_W-1:0] hold_top_reg;
  reg [  4*32-1:0] hold_bot_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg              phase2_reg;
  reg              phase2_late_reg;
  reg [BF_LAT-1:0] result1_pipe_reg;
  reg [BF_LAT-1:0] result2_pipe_reg;
  always @(posedge clk) begin
    if (!in_second) begin
      hold_top_reg <= in_reg[0];
    end
    if (in_second) begin
      hold_bot_reg <= in_reg[0][WORD_W-1:4*32];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase2_reg <= 1'b0;
      phase2_late_reg <= 1'b0;
      result1_pipe_reg <= {BF_LAT{1'b0}};
      result2_pipe_reg <= {BF_LAT{1'b0}};
    end else begin
      phase2_reg <= in_second;
      phase2_late_reg <= phase2_reg;
      result1_pipe_reg <= {result1_pipe_reg[BF_LAT-2:0], in_second};
      result2_pipe_reg <= {result2_pipe_reg[BF_LAT-2:0], phase2_reg};
    end
  end

  // first-stage results of a fused transfer, fed back to the inputs
  reg [BF_LAT-1:0] loop_pipe_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      loop_pipe_reg <= {BF_LAT{1'b0}};
    end else begin
      loop_pipe_reg <= {loop_pipe_reg[BF_LAT-2:0], fused && fire_pipe_reg[IN_LAT-1]};
    end
  end

  wire loop_back = loop_pipe_reg[BF_LAT-1];
  wire [1:0] out_tcode = (fused && !loop_back) ? tcode_second : tcode;

  wire result_second = result2_pipe_reg[BF_LAT-1];
  wire result_first = result1_pipe_reg[BF_LAT-1];
  wire hold_twiddle = l1pair && (gs ? phase2_late_reg : phase2_reg);

  reg [UNITS*32-1:0] twiddle_hold_reg;
  always @(posedge clk) begin
    twiddle_hold_reg <= gen_value;
  end

  // results routed back into words, declared here for the fused loop
  wire [WORD_W-1:0] out_word[0:NTT_LANES-1];

  // Fused loop: the first-stage results are wired straight into the second
  // stage's operand order, which is fixed for each direction, so the loop
  // passes two multiplexers on its way back into the butterflies.
  wire [WORD_W-1:0] word_t2[0:NTT_LANES-1];
  wire [WORD_W-1:0] word_t1[0:NTT_LANES-1];
  wire forward_loop = (tcode_second == 2'd2);

  // operand routing
  wire [31:0] op_top[0:UNITS-1];
  wire [31:0] op_bot[0:UNITS-1];
  genvar route;
  generate
    for (route = 0; route < UNITS; route = route + 1) begin : g_route
      localparam LANE = route / 4;
      localparam Q = route % 4;
      localparam J4 = Q;
      localparam J2 = (Q % 2) + 4 * (Q / 2);
      localparam J1 = 2 * Q;
      localparam PAIR_TOP = (NTT_LANES > 1) ? LANE - (LANE % 2) : 0;
      localparam PAIR_BOT = (NTT_LANES > 1) ? PAIR_TOP + 1 : 0;
      localparam COEF = (LANE % 2 == 1) ? Q + 4 : Q;
      wire [31:0] read_top = (tcode == 2'd2) ? in_reg[LANE][J1*32+:32] :
                             (tcode == 2'd1) ? in_reg[LANE][J2*32+:32] :
                             in_reg[LANE][J4*32+:32];
      wire [31:0] read_bot = (tcode == 2'd2) ? in_reg[LANE][(J1+1)*32+:32] :
                             (tcode == 2'd1) ? in_reg[LANE][(J2+2)*32+:32] :
                             in_reg[LANE][(J4+4)*32+:32];
      wire [31:0] loop_top = forward_loop ? word_t2[LANE][J1*32+:32] : word_t1[LANE][J2*32+:32];
      wire [31:0] loop_bot = forward_loop ? word_t2[LANE][(J1+1)*32+:32] : word_t1[LANE][(J2+2)*32+:32];
      wire [31:0] inword_top = loop_back ? loop_top : read_top;
      wire [31:0] inword_bot = loop_back ? loop_bot : read_bot;
      if (NTT_LANES > 1) begin : g_multi
        assign op_top[route] = pair ? in_reg[PAIR_TOP][COEF*32+:32] : inword_top;
        assign op_bot[route] = pair ? in_reg[PAIR_BOT][COEF*32+:32] : inword_bot;
      end else begin : g_single
        wire [31:0] single_top = phase2_reg ? hold_top_reg[(Q+4)*32+:32] : hold_top_reg[Q*32+:32];
        wire [31:0] single_bot = phase2_reg ? hold_bot_reg[Q*32+:32] : in_reg[0][Q*32+:32];
        assign op_top[route] = l1pair ? single_top : inword_top;
        assign op_bot[route] = l1pair ? single_bot : inword_bot;
      end
    end
  endgenerate

  // butterflies
  wire [31:0] res_top[0:UNITS-1];
  wire [31:0] res_bot[0:UNITS-1];
  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      wire [31:0] twiddle = const_twiddle ? const_value :
                            hold_twiddle ? twiddle_hold_reg[unit*32+:32] :
                            gen_value[unit*32+:32];
      sm_ntt_butterfly u_butterfly (
          .clk       (clk),
          .rst_n     (rst_n),
          .gs        (gs),
          .scale     (scale),
          .in_top    (op_top[unit]),
          .in_bot    (op_bot[unit]),
          .twiddle   (twiddle),
          .p         (p),
          .mu        (mu),
          .scaled_top(gen_value[unit*32+:32]),
          .sum_out   (gen_top[unit*32+:32]),
          .out_top   (res_top[unit]),
          .out_bot   (res_bot[unit])
      );
    end
  endgenerate

  // result routing
  genvar out_lane;
  genvar out_coef;
  generate
    for (out_lane = 0; out_lane < NTT_LANES; out_lane = out_lane + 1) begin : g_out_lane
      for (out_coef = 0; out_coef < WORD_COEFS; out_coef = out_coef + 1) begin : g_out_coef
        localparam BASE = out_lane * 4;
        localparam U4 = BASE + (out_coef % 4);
        localparam UP4 = (out_coef < 4);
        localparam U2 = BASE + (out_coef % 2) + 2 * (out_coef / 4);
        localparam UP2 = ((out_coef / 2) % 2 == 0);
        localparam U1 = BASE + out_coef / 2;
        localparam UP1 = (out_coef % 2 == 0);
        localparam PAIR_LANE = (NTT_LANES > 1) ? out_lane - (out_lane % 2) + out_coef / 4 : 0;
        localparam UPAIR = PAIR_LANE * 4 + (out_coef % 4);
        localparam PAIR_UP = (out_lane % 2 == 0);

        wire [31:0] value_t1 = UP1 ? res_top[U1] : res_bot[U1];
        wire [31:0] value_t2 = UP2 ? res_top[U2] : res_bot[U2];
        wire [31:0] value_t4 = UP4 ? res_top[U4] : res_bot[U4];
        wire [31:0] inword_value = (out_tcode == 2'd2) ? value_t1 :
                                   (out_tcode == 2'd1) ? value_t2 : value_t4;

        assign word_t1[out_lane][out_coef*32+:32] = value_t1;
        assign word_t2[out_lane][out_coef*32+:32] = value_t2;
        wire [31:0] pair_value = PAIR_UP ? res_top[UPAIR] : res_bot[UPAIR];

        assign out_word[out_lane][out_coef*32+:32] = (pair && NTT_LANES > 1) ? pair_value : inword_value;
      end
    end
  endgenerate

  // single-lane pair output holds
  reg [4*32-1:0] first_top_reg;
  reg [4*32-1:0] first_bot_reg;
  reg [WORD_W-1:0] second_word_reg;
  reg [4*32-1:0] result_top_high;
  reg [4*32-1:0] result_bot_high;
  integer unit_index;
  always @* begin
    for (unit_index = 0; unit_index < 4; unit_index = unit_index + 1) begin
      result_top_high[unit_index*32+:32] = res_top[unit_index];
      result_bot_high[unit_index*32+:32] = res_bot[unit_index];
    end
  end

  always @(posedge clk) begin
    if (result_first) begin
      first_top_reg <= result_top_high;
      first_bot_reg <= result_bot_high;
    end
    if (result_second) begin
      second_word_reg <= {result_bot_high, first_bot_reg};
    end
  end

  // write data
  reg [WORD_W-1:0] wr_reg[0:NTT_LANES-1];
  always @(posedge clk) begin
    for (lane_index = 0; lane_index < NTT_LANES; lane_index = lane_index + 1) begin
      wr_reg[lane_index] <= out_word[lane_index];
    end
    if (l1pair) begin
      wr_reg[0] <= result_second ? {result_top_high, first_top_reg} : second_word_reg;
    end
  end

  genvar wr_lane;
  generate
    for (wr_lane = 0; wr_lane < NTT_LANES; wr_lane = wr_lane + 1) begin : g_wr
      assign wr_data[wr_lane*WORD_W+:WORD_W] = wr_reg[wr_lane];
    end
  endgenerate

endmodule
