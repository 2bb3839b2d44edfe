// Correction and wide reduction of one output prime y for every lane. The lazy
// sum cnt 2^62 + hi 2^31 + lo is folded with d = 2^31 mod y and e = 2^62 mod y,
// together with the correction, into a value below 2^62. A Barrett step with
// mu = floor(2^62 / y) then leaves a remainder below 3y, which the last stage
// brings into [0, y).
module sm_scale_red #(
    parameter LANES = 4,
    parameter CNT_W = 5,
    parameter V_W = 36,
    parameter V_SMALL_W = 5,
    parameter ROTATION = 0
) (
    input clk,
    input rst_n,
    input flush,

    input cfg_raw,

    // sums, estimates and constants of the output prime
    input                        in_valid,
    input [LANES*(CNT_W+62)-1:0] in_acc,
    input [       LANES*V_W-1:0] in_v,
    input [                31:0] in_p,
    input [                31:0] in_mu,
    input [                29:0] in_d,
    input [                31:0] in_e,
    input [                31:0] in_y_minus_c,

    output                out_valid,
    output [LANES*32-1:0] out_res
);

  localparam ACC_W = CNT_W + 62;
  localparam HALF_W = 31;
  localparam FOLD_W = 62;
  localparam CORR_W = V_SMALL_W + 32;
  localparam TOP_W = CNT_W + 32;
  localparam R_W = 34;
  localparam D_W = 30;
  localparam MID_W = HALF_W + D_W;

  // S1: fold products and correction
  reg                    s1_valid_reg;
  reg [            31:0] s1_p_reg;
  reg [            31:0] s1_mu_reg;
  reg [LANES*FOLD_W-1:0] s1_mid_reg;
  reg [ LANES*TOP_W-1:0] s1_top_reg;
  reg [LANES*CORR_W-1:0] s1_corr_reg;
  reg [LANES*HALF_W-1:0] s1_low_reg;

  // S2: folded sum
  reg                    s2_valid_reg;
  reg [            31:0] s2_p_reg;
  reg [            31:0] s2_mu_reg;
  reg [LANES*FOLD_W-1:0] s2_x_reg;

  // S3: quotient estimate
  reg                    s3_valid_reg;
  reg [            31:0] s3_p_reg;
  reg [    LANES*32-1:0] s3_qhat_reg;
  reg [   LANES*R_W-1:0] s3_x_reg;

  // S4: quotient times p
  reg                    s4_valid_reg;
  reg [            31:0] s4_p_reg;
  reg [   LANES*R_W-1:0] s4_qp_reg;
  reg [   LANES*R_W-1:0] s4_x_reg;

  // S5: residue
  reg                    s5_valid_reg;
  reg [    LANES*32-1:0] s5_res_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_p_reg  <= in_p;
    s1_mu_reg <= in_mu;
    s2_p_reg  <= s1_p_reg;
    s2_mu_reg <= s1_mu_reg;
    s3_p_reg  <= s2_p_reg;
    s4_p_reg  <= s3_p_reg;
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ACC_W-1:0] acc = in_acc[lane*ACC_W+:ACC_W];
      wire [V_W-1:0] v = in_v[lane*V_W+:V_W];
      wire [MID_W-1:0] mid = acc[61:31] * in_d;
      wire [TOP_W-1:0] top = acc[ACC_W-1:62] * in_e;
      wire [CORR_W-1:0] corr_mul = v[V_SMALL_W-1:0] * in_y_minus_c;
      wire [CORR_W-1:0] corr = (!ROTATION && cfg_raw) ? {{(CORR_W - V_W) {1'b0}}, v} : corr_mul;

      wire [FOLD_W-1:0] fold = s1_mid_reg[lane*FOLD_W+:FOLD_W] +
                               {{(FOLD_W - TOP_W) {1'b0}}, s1_top_reg[lane*TOP_W+:TOP_W]} +
                               {{(FOLD_W - CORR_W) {1'b0}}, s1_corr_reg[lane*CORR_W+:CORR_W]} +
                               {{(FOLD_W - HALF_W) {1'b0}}, s1_low_reg[lane*HALF_W+:HALF_W]};

      // the quotient estimate is the upper half of the product
      /* verilator lint_off UNUSEDSIGNAL */
      wire [63:0] qhat_full = s2_x_reg[lane*FOLD_W+30+:32] * s2_mu_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [R_W-1:0] qp = s3_qhat_reg[lane*32+:32] * s3_p_reg;

      wire [R_W-1:0] p1 = {{(R_W - 32) {1'b0}}, s4_p_reg};
      wire [R_W-1:0] p2 = {p1[R_W-2:0], 1'b0};
      wire [31:0] r0 = s4_x_reg[lane*R_W+:32] - s4_qp_reg[lane*R_W+:32];
      wire [R_W-1:0] r1 = s4_x_reg[lane*R_W+:R_W] - s4_qp_reg[lane*R_W+:R_W] - p1;
      wire [R_W-1:0] r2 = s4_x_reg[lane*R_W+:R_W] - s4_qp_reg[lane*R_W+:R_W] - p2;
      wire [31:0] res = !r2[R_W-1] ? r2[31:0] : !r1[R_W-1] ? r1[31:0] : r0;

      always @(posedge clk) begin
        s1_mid_reg[lane*FOLD_W+:FOLD_W]  <= {{(FOLD_W - MID_W) {1'b0}}, mid};
        s1_top_reg[lane*TOP_W+:TOP_W]    <= top;
        s1_corr_reg[lane*CORR_W+:CORR_W] <= corr;
        s1_low_reg[lane*HALF_W+:HALF_W]  <= acc[HALF_W-1:0];

        s2_x_reg[lane*FOLD_W+:FOLD_W]    <= fold;

        s3_qhat_reg[lane*32+:32]         <= qhat_full[63:32];
        s3_x_reg[lane*R_W+:R_W]          <= s2_x_reg[lane*FOLD_W+:R_W];

        s4_qp_reg[lane*R_W+:R_W]         <= qp;
        s4_x_reg[lane*R_W+:R_W]          <= s3_x_reg[lane*R_W+:R_W];

        s5_res_reg[lane*32+:32]          <= res;
      end
    end
  endgenerate

  assign out_valid = s5_valid_reg;
  assign out_res   = s5_res_reg;

endmodule
