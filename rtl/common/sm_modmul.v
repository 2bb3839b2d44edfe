// Four-stage Barrett modular multiplier: the product in stage 1, then the
// three reduction stages of sm_modred. P_W is the prime width
// (2^(P_W-1) < p < 2^P_W) and mu = floor(2^(2 P_W) / p).
module sm_modmul #(
    parameter P_W   = 31,
    parameter TAG_W = 1
) (
    input              clk,
    input              rst_n,
    input              en,
    input              in_valid,
    input  [    P_W:0] in_a,
    input  [    P_W:0] in_b,
    input  [    P_W:0] in_p,
    input  [    P_W:0] in_mu,
    input  [TAG_W-1:0] in_tag,
    output             out_valid,
    output [    P_W:0] out_r,
    output [TAG_W-1:0] out_tag
);

  localparam D_W = P_W + 1;

  // stage 1: product
  reg              s1_valid_reg;
  reg  [2*P_W-1:0] s1_x_reg;
  reg  [  D_W-1:0] s1_p_reg;
  reg  [  D_W-1:0] s1_mu_reg;
  reg  [TAG_W-1:0] s1_tag_reg;

  // Operands are below p, so the product fits 2 P_W bits.
  wire [2*P_W-1:0] s1_x_next = in_a * in_b;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (en) begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      s1_x_reg   <= s1_x_next;
      s1_p_reg   <= in_p;
      s1_mu_reg  <= in_mu;
      s1_tag_reg <= in_tag;
    end
  end

  sm_modred #(
      .P_W  (P_W),
      .TAG_W(TAG_W)
  ) u_red (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (s1_valid_reg),
      .in_x     (s1_x_reg),
      .in_p     (s1_p_reg),
      .in_mu    (s1_mu_reg),
      .in_tag   (s1_tag_reg),
      .out_valid(out_valid),
      .out_r    (out_r),
      .out_tag  (out_tag)
  );

endmodule
