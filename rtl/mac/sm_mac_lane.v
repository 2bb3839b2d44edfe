// One sm_mac lane: operand registers, then the registered 64-bit product.
module sm_mac_lane (
    input clk,

    input        load_operands,
    input [31:0] a,
    input [31:0] b,

    input         load_product,
    output [63:0] product
);

  reg [31:0] a_reg;
  reg [31:0] b_reg;
  reg [63:0] product_reg;

  always @(posedge clk) begin
    if (load_operands) begin
      a_reg <= a;
      b_reg <= b;
    end
    if (load_product) begin
      product_reg <= a_reg * b_reg;
    end
  end

  assign product = product_reg;

endmodule
