// Galois element g of a command and its inverse h = g^-1 mod 2N.
// ROTATE raises 5 to the step by left-to-right square-and-multiply, one bit per
// cycle, with the times-5 done as a shift and add. h comes from Newton steps
// h' = h (2 - g h) modulo 2^(LOGN_MAX+1), starting from h = g, which is exact to
// three bits for every odd g. One truncated multiplier serves both.
module sm_auto_galois #(
    parameter LOGN_MAX = 14
) (
    input               clk,
    input               rst_n,
    input               start,
    input  [       7:0] opcode,
    // only the low bits and the sign of a step reach the result
    /* verilator lint_off UNUSEDSIGNAL */
    input  [      31:0] arg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [       4:0] logn,
    output              done,
    output [LOGN_MAX:0] g,
    output [LOGN_MAX:0] h
);

  // the shared definitions are included whole, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  localparam L_MAX = 8;
  localparam BUTTERFLIES = 16;
  localparam AXI_ADDR_W = 40;
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam INDEX_W = LOGN_MAX + 1;
  localparam EXP_W = LOGN_MAX;
  localparam COUNT_W = 5;

  // Newton steps until the exact bits (3, 6, 12, ...) cover INDEX_W
  function integer newton_steps;
    input integer width;
    integer bits;
    begin
      newton_steps = 0;
      for (bits = 3; bits < width; bits = bits * 2) begin
        newton_steps = newton_steps + 1;
      end
    end
  endfunction

  localparam NEWTON_PHASES = 2 * newton_steps(INDEX_W);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_POWER = 2'd1;
  localparam [STATE_W-1:0] ST_INVERT = 2'd2;

  reg  [STATE_W-1:0] state_reg;
  reg                done_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg  [INDEX_W-1:0] mask_reg;
  reg  [  EXP_W-1:0] exp_reg;
  reg  [INDEX_W-1:0] g_reg;
  reg  [INDEX_W-1:0] h_reg;
  reg  [INDEX_W-1:0] t_reg;

  // command decode
  wire [        5:0] mask_shift = {1'b0, logn} + 6'd1;
  wire [INDEX_W-1:0] start_mask = ~({INDEX_W{1'b1}} << mask_shift);
  wire [  EXP_W-1:0] half = start_mask[EXP_W:1] ^ {1'b0, start_mask[EXP_W:2]};
  wire [  EXP_W-1:0] start_exp = arg[EXP_W-1:0] + (arg[GALOIS_W-1] ? half : {EXP_W{1'b0}});
  wire [INDEX_W-1:0] start_g = (opcode == OP_CONJ) ? start_mask : arg[INDEX_W-1:0] & start_mask;

  // shared multiplier, low half only
  wire               newton_t = !count_reg[0];
  wire [INDEX_W-1:0] mul_a = (state_reg == ST_POWER) ? g_reg : h_reg;
  wire [INDEX_W-1:0] mul_b = (state_reg == ST_POWER) ? g_reg : newton_t ? g_reg : t_reg;
  wire [INDEX_W-1:0] product = mul_a * mul_b;

  wire [INDEX_W-1:0] square_times = exp_reg[EXP_W-1] ? product + (product << 2) : product;
  wire               power_last = count_reg == {COUNT_W{1'b0}};
  wire               invert_last = count_reg == NEWTON_PHASES[COUNT_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= state_reg == ST_INVERT && invert_last;
      if (start) begin
        state_reg <= (opcode == OP_ROTATE) ? ST_POWER : ST_INVERT;
      end else if (state_reg == ST_POWER && power_last) begin
        state_reg <= ST_INVERT;
      end else if (state_reg == ST_INVERT && invert_last) begin
        state_reg <= ST_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      mask_reg  <= start_mask;
      exp_reg   <= start_exp;
      g_reg     <= (opcode == OP_ROTATE) ? {{(INDEX_W - 1) {1'b0}}, 1'b1} : start_g;
      h_reg     <= start_g;
      count_reg <= (opcode == OP_ROTATE) ? EXP_W[COUNT_W-1:0] - 1'b1 : {COUNT_W{1'b0}};
    end else if (state_reg == ST_POWER) begin
      g_reg     <= square_times & mask_reg;
      h_reg     <= square_times & mask_reg;
      exp_reg   <= exp_reg << 1;
      count_reg <= power_last ? {COUNT_W{1'b0}} : count_reg - 1'b1;
    end else if (state_reg == ST_INVERT) begin
      // t = 2 - g h, then h = h t
      if (newton_t) begin
        t_reg <= {{(INDEX_W - 2) {1'b0}}, 2'd2} - product;
      end else begin
        h_reg <= invert_last ? product & mask_reg : product;
      end
      count_reg <= count_reg + 1'b1;
    end
  end

  assign done = done_reg;
  assign g = g_reg;
  assign h = h_reg;

endmodule
