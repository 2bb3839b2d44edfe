// One group of eight sm_mac lanes. Each lane registers its two 32-bit operands
// and then their full 64-bit product, so the multiply has a stage to itself.
module sm_mac_lanes (
    input clk,

    input            load_operands,
    input [8*32-1:0] a,
    input [8*32-1:0] b,

    input             load_product,
    output [8*64-1:0] product
);

  localparam COEFS = 8;
  localparam COEF_W = 32;
  localparam SUM_W = 64;

  integer k;

  reg [COEFS*COEF_W-1:0] a_reg;
  reg [COEFS*COEF_W-1:0] b_reg;
  reg [COEFS*SUM_W-1:0] product_reg;
  reg [COEFS*SUM_W-1:0] product_next;

  always @(*) begin
    for (k = 0; k < COEFS; k = k + 1) begin
      product_next[k*SUM_W+:SUM_W] = a_reg[k*COEF_W+:COEF_W] * b_reg[k*COEF_W+:COEF_W];
    end
  end

  always @(posedge clk) begin
    if (load_operands) begin
      a_reg <= a;
      b_reg <= b;
    end
    if (load_product) begin
      product_reg <= product_next;
    end
  end

  assign product = product_reg;

endmodule
