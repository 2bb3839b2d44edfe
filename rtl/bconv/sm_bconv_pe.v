// Output processing element of the base converter. It holds the constants of
// one output prime and keeps a lazy sum of products per lane, with the carries
// out of bit 62 counted separately so that no adder is wider than 63 bits.
// At the end of a coefficient group the sum is loaded into the result chain,
// which shifts two elements per cycle towards sm_scale.
module sm_bconv_pe #(
    parameter LANES  = 4,
    parameter CONSTS = 16,
    parameter CIDX_W = 4,
    parameter CNT_W  = 5
) (
    input clk,
    input rst_n,
    input flush,

    // constant load
    input              ld_en,
    input [CIDX_W-1:0] ld_idx,
    input [      31:0] ld_data,

    // input bus
    input                in_valid,
    input                in_use,
    input                in_first,
    input                in_last,
    input [  CIDX_W-1:0] in_cidx,
    input [LANES*32-1:0] in_y,

    // result chain
    output                        done,
    input  [LANES*(CNT_W+62)-1:0] chain_in,
    output [LANES*(CNT_W+62)-1:0] chain_out
);

  localparam PROD_W = 62;
  localparam ACC_W = CNT_W + PROD_W;

  reg [            31:0] const_reg     [0:CONSTS-1];

  // register stage
  reg                    s1_valid_reg;
  reg                    s1_use_reg;
  reg                    s1_first_reg;
  reg                    s1_last_reg;
  reg [    LANES*32-1:0] s1_y_reg;
  reg [            31:0] s1_const_reg;

  // multiply stage
  reg                    s2_acc_reg;
  reg                    s2_first_reg;
  reg                    s2_last_reg;
  reg [LANES*PROD_W-1:0] s2_prod_reg;

  // accumulators
  reg [LANES*PROD_W-1:0] acc_lo_reg;
  reg [       LANES-1:0] acc_carry_reg;
  reg [ LANES*CNT_W-1:0] acc_cnt_reg;
  reg                    acc_done_reg;

  reg [ LANES*ACC_W-1:0] hold_reg;

  // constants
  always @(posedge clk) begin
    if (ld_en) begin
      const_reg[ld_idx] <= ld_data;
    end
  end

  // control flags
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
      s2_acc_reg   <= 1'b0;
      s2_last_reg  <= 1'b0;
      acc_done_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_acc_reg   <= s1_valid_reg && s1_use_reg;
      s2_last_reg  <= s1_valid_reg && s1_last_reg;
      acc_done_reg <= s2_last_reg;
    end
  end

  always @(posedge clk) begin
    s1_use_reg   <= in_use;
    s1_first_reg <= in_first;
    s1_last_reg  <= in_last;
    s1_y_reg     <= in_y;
    s1_const_reg <= const_reg[in_cidx];
    s2_first_reg <= s1_first_reg;
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [      31:0] y = s1_y_reg[lane*32+:32];
      // both factors are residues below 2^31, so the product has 62 bits
      wire [PROD_W-1:0] product = y * s1_const_reg;
      wire [PROD_W-1:0] lo = acc_lo_reg[lane*PROD_W+:PROD_W];
      wire [ CNT_W-1:0] cnt = acc_cnt_reg[lane*CNT_W+:CNT_W];
      wire [ CNT_W-1:0] cnt_total = cnt + {{(CNT_W - 1) {1'b0}}, acc_carry_reg[lane]};
      wire [PROD_W-1:0] base_lo = s2_first_reg ? {PROD_W{1'b0}} : lo;
      wire [ CNT_W-1:0] base_cnt = s2_first_reg ? {CNT_W{1'b0}} : cnt_total;
      wire [  PROD_W:0] sum = {1'b0, base_lo} + {1'b0, s2_prod_reg[lane*PROD_W+:PROD_W]};

      // multiply
      always @(posedge clk) begin
        s2_prod_reg[lane*PROD_W+:PROD_W] <= product;
      end

      // accumulate, the carry out of bit 62 joins the count one cycle later
      always @(posedge clk) begin
        if (s2_acc_reg) begin
          acc_lo_reg[lane*PROD_W+:PROD_W] <= sum[PROD_W-1:0];
          acc_carry_reg[lane]             <= sum[PROD_W];
          acc_cnt_reg[lane*CNT_W+:CNT_W]  <= base_cnt;
        end
      end

      // result chain
      always @(posedge clk) begin
        if (acc_done_reg) begin
          hold_reg[lane*ACC_W+:ACC_W] <= {cnt_total, lo};
        end else begin
          hold_reg[lane*ACC_W+:ACC_W] <= chain_in[lane*ACC_W+:ACC_W];
        end
      end
    end
  endgenerate

  assign done      = acc_done_reg;
  assign chain_out = hold_reg;

endmodule
