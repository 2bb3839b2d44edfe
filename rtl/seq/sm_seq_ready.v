// Ready bits of the workspace limbs. A bit is cleared at command start and
// set once every write to its limb has its write response: by a STORE
// completion for one limb, or by a column pass completion for its output
// range. Reads test one limb (LOAD) or a range (column pass input).
module sm_seq_ready #(
    parameter LIMBS = 256,
    parameter LIMB_BITS = 8
) (
    input clk,
    input rst_n,
    input clear,

    // sets
    input                 set_one,
    input [LIMB_BITS-1:0] set_one_limb,
    input                 set_range,
    input [LIMB_BITS-1:0] set_lo,
    input [LIMB_BITS-1:0] set_hi,

    // tests
    input  [LIMB_BITS-1:0] test_one_limb,
    output                 test_one_ok,
    input  [LIMB_BITS-1:0] test_lo,
    input  [LIMB_BITS-1:0] test_hi,
    output                 test_range_ok,

    output [LIMBS-1:0] ready
);

  reg [LIMBS-1:0] ready_reg;
  reg [LIMBS-1:0] set_mask;
  reg [LIMBS-1:0] test_mask;

  integer i;
  always @(*) begin
    for (i = 0; i < LIMBS; i = i + 1) begin
      set_mask[i]  = (set_range && (i[LIMB_BITS:0] >= {1'b0, set_lo}) && (i[LIMB_BITS:0] < {1'b0, set_hi})) ||
                     (set_one && (i[LIMB_BITS:0] == {1'b0, set_one_limb}));
      test_mask[i] = (i[LIMB_BITS:0] >= {1'b0, test_lo}) && (i[LIMB_BITS:0] < {1'b0, test_hi});
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ready_reg <= {LIMBS{1'b0}};
    end else begin
      ready_reg <= ready_reg | set_mask;
    end
  end

  assign test_one_ok   = ready_reg[test_one_limb];
  assign test_range_ok = &(ready_reg | ~test_mask);
  assign ready         = ready_reg;

endmodule
