// One radix-2 butterfly with a shared Barrett multiplier. Cooley-Tukey
// multiplies the lower input first and adds after the product; Gentleman-Sande
// adds first and multiplies the difference. Both take five cycles from the
// operands to the result, so the two outputs line up for either direction.
module sm_ntt_butterfly (
    input         clk,
    input         rst_n,
    input         gs,
    input         scale,
    input  [31:0] in_top,
    input  [31:0] in_bot,
    input  [31:0] twiddle,
    input  [31:0] p,
    input  [31:0] mu,
    input  [31:0] scaled_top,
    output [31:0] sum_out,
    output [31:0] out_top,
    output [31:0] out_bot
);

  localparam DELAY = 4;

  // Both candidates are formed side by side from the operands, so each
  // needs one carry-propagate add; operands are below p < 2^31.
  function [31:0] add_mod;
    input [31:0] a;
    input [31:0] b;
    input [31:0] m;
    reg [31:0] sum;
    reg [32:0] reduced;
    begin
      sum = a + b;
      reduced = {1'b0, a} + {1'b0, b} - {1'b0, m};
      add_mod = reduced[32] ? sum : reduced[31:0];
    end
  endfunction

  function [31:0] sub_mod;
    input [31:0] a;
    input [31:0] b;
    input [31:0] m;
    reg [32:0] diff;
    reg [31:0] wrapped;
    begin
      diff = {1'b0, a} - {1'b0, b};
      wrapped = a - b + m;
      sub_mod = diff[32] ? wrapped : diff[31:0];
    end
  endfunction

  // Gentleman-Sande sum and difference
  reg [31:0] sum_reg;
  reg [31:0] diff_reg;
  always @(posedge clk) begin
    sum_reg  <= add_mod(in_top, in_bot, p);
    diff_reg <= sub_mod(in_top, in_bot, p);
  end

  // product
  wire [31:0] product;
  wire        product_valid;
  wire        product_tag;
  sm_modmul #(
      .TAG_W(1)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .in_a     (gs ? diff_reg : in_bot),
      .in_b     (twiddle),
      .in_p     (p),
      .in_mu    (mu),
      .in_tag   (1'b0),
      .out_valid(product_valid),
      .out_r    (product),
      .out_tag  (product_tag)
  );

  // upper operand delay
  reg [31:0] delay_reg[0:DELAY-1];
  integer i;
  always @(posedge clk) begin
    delay_reg[0] <= gs ? sum_reg : in_top;
    for (i = 1; i < DELAY; i = i + 1) begin
      delay_reg[i] <= delay_reg[i-1];
    end
  end

  // Cooley-Tukey sum and difference
  reg [31:0] ct_top_reg;
  reg [31:0] ct_bot_reg;
  always @(posedge clk) begin
    ct_top_reg <= add_mod(delay_reg[DELAY-1], product, p);
    ct_bot_reg <= sub_mod(delay_reg[DELAY-1], product, p);
  end

  assign sum_out = sum_reg;
  assign out_top = gs ? (scale ? scaled_top : delay_reg[DELAY-1]) : ct_top_reg;
  assign out_bot = gs ? product : ct_bot_reg;

  // the multiplier runs every cycle, so its valid and tag are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_product = product_valid | product_tag;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
