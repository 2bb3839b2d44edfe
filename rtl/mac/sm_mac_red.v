// One reducer group of sm_mac: eight coefficients of a closed accumulator word.
// A lazy sum can be as large as 2^64, while sm_modred takes values below 2^62.
// So the first stage replaces bits 63:62 by their residue, forming the sum
// with and without a subtraction of p side by side, and sm_modred does the rest.
module sm_mac_red #(
    parameter TAG_W = 2
) (
    input clk,
    input rst_n,
    input en,

    input             in_valid,
    input [ 8*64-1:0] in_x,
    input [TAG_W-1:0] in_tag,

    // t 2^62 mod p and p minus that, for t = 0 to 3
    input [31:0] p,
    input [31:0] mu,
    input [4*32-1:0] fold_add,
    input [4*32-1:0] fold_sub,

    output             out_valid,
    output [ 8*32-1:0] out_r,
    output [TAG_W-1:0] out_tag
);

  localparam COEFS = 8;
  localparam COEF_W = 32;
  localparam SUM_W = 64;
  localparam FOLD_W = 62;

  integer              k;

  // fold bits 63:62
  reg     [FOLD_W-1:0] fold_next[0:COEFS-1];
  reg     [       1:0] top;
  reg     [  FOLD_W:0] up;
  reg     [FOLD_W-1:0] down;

  always @(*) begin
    for (k = 0; k < COEFS; k = k + 1) begin
      top = in_x[k*SUM_W+FOLD_W+:2];
      up   = {1'b0, in_x[k*SUM_W+:FOLD_W]} + {{(FOLD_W - COEF_W + 1) {1'b0}}, fold_add[top*COEF_W+:COEF_W]};
      down = in_x[k*SUM_W+:FOLD_W] - {{(FOLD_W - COEF_W) {1'b0}}, fold_sub[top*COEF_W+:COEF_W]};
      fold_next[k] = up[FOLD_W] ? down : up[FOLD_W-1:0];
    end
  end

  reg              fold_valid_reg;
  reg [ TAG_W-1:0] fold_tag_reg;
  reg [FOLD_W-1:0] fold_reg       [0:COEFS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      fold_valid_reg <= 1'b0;
    end else if (en) begin
      fold_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (en && in_valid) begin
      fold_tag_reg <= in_tag;
      for (k = 0; k < COEFS; k = k + 1) begin
        fold_reg[k] <= fold_next[k];
      end
    end
  end

  // Barrett stages
  genvar gk;

  generate
    for (gk = 0; gk < COEFS; gk = gk + 1) begin : g_lane
      wire             lane_valid;
      wire [TAG_W-1:0] lane_tag;

      sm_modred #(
          .P_W  (31),
          .TAG_W(TAG_W)
      ) u_modred (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (en),
          .in_valid (fold_valid_reg),
          .in_x     (fold_reg[gk]),
          .in_p     (p),
          .in_mu    (mu),
          .in_tag   (fold_tag_reg),
          .out_valid(lane_valid),
          .out_r    (out_r[gk*COEF_W+:COEF_W]),
          .out_tag  (lane_tag)
      );

      // every lane carries the same valid and tag, so lane 0 speaks for all
      if (gk == 0) begin : g_tag
        assign out_valid = lane_valid;
        assign out_tag   = lane_tag;
      end else begin : g_tag_unused
        /* verilator lint_off UNUSEDSIGNAL */
        wire [TAG_W:0] unused_tag = {lane_valid, lane_tag};
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

endmodule
