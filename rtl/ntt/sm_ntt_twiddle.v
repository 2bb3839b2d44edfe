// Twiddle generator: one Barrett multiplier per butterfly, each running four
// interleaved geometric chains T(c) = T(c-4) * F. A stage starts with eight
// warm-up cycles that turn the chain's base A into A, A x1, A x2, A x1 x2 in
// the four pipeline slots, so the seed engine only hands over one base per
// butterfly. In a fused transfer the even slots run the chains of the first
// stage and the odd slots those of the second, whose values are needed five
// cycles later, so the odd chains hold their seeds for one extra round. In
// scale mode the multipliers scale the upper outputs of the last inverse
// stage by N^-1 instead.
module sm_ntt_twiddle #(
    parameter BUTTERFLIES = 16
) (
    input clk,
    input rst_n,

    input       warm_base,
    input       warm_step,
    input       scale,
    input [1:0] slot,
    input       gate,
    input       fused,
    input       hold,

    input [BUTTERFLIES*32-1:0] base,
    input [BUTTERFLIES*32-1:0] base_second,
    input [              31:0] step_odd,
    input [              31:0] step_high,
    input [              31:0] step_high_second,
    input [              31:0] factor,
    input [              31:0] factor_second,
    input [              31:0] scale_factor,
    input [BUTTERFLIES*32-1:0] top,
    input [              31:0] p,
    input [              31:0] mu,

    output [BUTTERFLIES*32-1:0] value
);

  localparam [31:0] ONE = 32'd1;

  wire second = fused && slot[0];
  wire [31:0] step_b = warm_base ? (slot[0] ? step_odd : ONE) :
                       warm_step ? (slot[1] ? (second ? step_high_second : step_high) : ONE) :
                       scale ? scale_factor :
                       (gate && !hold) ? (second ? factor_second : factor) : ONE;

  genvar unit;
  generate
    for (unit = 0; unit < BUTTERFLIES; unit = unit + 1) begin : g_unit
      wire [31:0] out_r;
      wire        out_valid;
      wire        out_tag;
      wire [31:0] seed = second ? base_second[unit*32+:32] : base[unit*32+:32];
      wire [31:0] operand = warm_base ? seed : scale ? top[unit*32+:32] : out_r;
      sm_modmul #(
          .TAG_W(1)
      ) u_mul (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (1'b1),
          .in_a     (operand),
          .in_b     (step_b),
          .in_p     (p),
          .in_mu    (mu),
          .in_tag   (1'b0),
          .out_valid(out_valid),
          .out_r    (out_r),
          .out_tag  (out_tag)
      );
      assign value[unit*32+:32] = out_r;

      // the chain runs every cycle, so valid and tag are not needed
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_chain = out_valid | out_tag;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
