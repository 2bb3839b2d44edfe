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

  genvar k;

  // Each lane is a module of its own, so that the layout can place it as one
  // block and reuse it for all eight.
  generate
    for (k = 0; k < COEFS; k = k + 1) begin : g_lane
      sm_mac_lane u_lane (
          .clk          (clk),
          .load_operands(load_operands),
          .a            (a[k*COEF_W+:COEF_W]),
          .b            (b[k*COEF_W+:COEF_W]),
          .load_product (load_product),
          .product      (product[k*SUM_W+:SUM_W])
      );
    end
  endgenerate

endmodule
