// Lazy accumulators of sm_mac and their hand-off to the reducers. Three word
// accumulators of 64-bit coefficients take the lane products of each beat,
// an addend word and, for the TENSOR c1, the other two products negated.
// An accumulator that has its last term is pending until a reducer takes it,
// and a new beat enters only once every pending word is taken.
module sm_mac_acc #(
    parameter LANE_GROUPS = 4,
    parameter RED_GROUPS  = 2,
    parameter WIDX_W      = 11
) (
    input clk,
    input rst_n,
    input en,

    // beat from the lane products
    input                         in_take,
    output                        in_ready,
    input                         in_tensor,
    input                         in_fresh,
    input  [                 2:0] in_close,
    input  [          WIDX_W-1:0] in_word,
    input  [     LANE_GROUPS-1:0] in_lane_valid,
    input  [   2*LANE_GROUPS-1:0] in_lane_target,
    input  [LANE_GROUPS*8*64-1:0] in_product,
    input  [                 2:0] in_add_target,
    input  [            8*32-1:0] in_add,

    // closed words to the reducers, tagged with accumulator and word
    output [           RED_GROUPS-1:0] red_valid,
    output [      RED_GROUPS*8*64-1:0] red_x,
    output [RED_GROUPS*(WIDX_W+2)-1:0] red_tag
);

  localparam COEFS = 8;
  localparam COEF_W = 32;
  localparam SUM_W = 64;
  localparam WORD_SUM_W = COEFS * SUM_W;
  localparam ACCS = 3;
  localparam TAG_W = WIDX_W + 2;

  integer g;
  integer j;
  integer k;
  integer r;

  // sum of four terms plus a carry-in of 0 to 2, with one carry-propagate add
  function automatic [SUM_W-1:0] add4;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    input [SUM_W-1:0] d;
    input [1:0] carry_in;
    reg [SUM_W-1:0] sum1;
    reg [SUM_W-1:0] carry1;
    reg [SUM_W-1:0] sum2;
    reg [SUM_W-1:0] carry2;
    begin
      sum1 = a ^ b ^ c;
      carry1 = {
        (a[SUM_W-2:0] & b[SUM_W-2:0]) | (a[SUM_W-2:0] & c[SUM_W-2:0]) |
                (b[SUM_W-2:0] & c[SUM_W-2:0]),
        carry_in[0]
      };
      sum2 = sum1 ^ carry1 ^ d;
      carry2 = {
        (sum1[SUM_W-2:0] & carry1[SUM_W-2:0]) | (sum1[SUM_W-2:0] & d[SUM_W-2:0]) |
                (carry1[SUM_W-2:0] & d[SUM_W-2:0]),
        carry_in[1]
      };
      add4 = sum2 + carry2;
    end
  endfunction

  reg [WORD_SUM_W-1:0] acc_reg  [0:ACCS-1];
  reg [    WIDX_W-1:0] word_reg;
  reg [      ACCS-1:0] pend_reg;

  // products by accumulator
  reg [WORD_SUM_W-1:0] term     [0:ACCS-1];

  always @(*) begin
    for (k = 0; k < ACCS; k = k + 1) begin
      term[k] = {WORD_SUM_W{1'b0}};
      for (g = 0; g < LANE_GROUPS; g = g + 1) begin
        if (in_lane_valid[g] && in_lane_target[2*g+:2] == k[1:0]) begin
          term[k] = term[k] | in_product[g*WORD_SUM_W+:WORD_SUM_W];
        end
      end
    end
  end

  // TENSOR c1 = x - c0 - c2, the other sums take their product and addend
  reg [WORD_SUM_W-1:0] acc_next  [0:ACCS-1];
  reg [     SUM_W-1:0] base;
  reg [     SUM_W-1:0] third;
  reg [     SUM_W-1:0] fourth;
  reg [           1:0] carry_in;
  reg                  karatsuba;

  always @(*) begin
    for (k = 0; k < ACCS; k = k + 1) begin
      karatsuba = in_tensor && k == 1;
      carry_in  = karatsuba ? 2'b11 : 2'b00;
      for (j = 0; j < COEFS; j = j + 1) begin
        base = in_fresh ? {SUM_W{1'b0}} : acc_reg[k][j*SUM_W+:SUM_W];
        third = karatsuba ? ~term[0][j*SUM_W+:SUM_W] :
                in_add_target[k] ? {{(SUM_W - COEF_W) {1'b0}}, in_add[j*COEF_W+:COEF_W]} :
                {SUM_W{1'b0}};
        fourth = karatsuba ? ~term[2][j*SUM_W+:SUM_W] : {SUM_W{1'b0}};
        acc_next[k][j*SUM_W+:SUM_W] = add4(base, term[k][j*SUM_W+:SUM_W], third, fourth, carry_in);
      end
    end
  end

  // the first pending accumulators go to the reducers, lowest first
  reg [      ACCS-1:0] issue;
  reg [RED_GROUPS-1:0] slot_valid;
  reg [           1:0] slot_acc   [0:RED_GROUPS-1];
  reg [      ACCS-1:0] left;

  always @(*) begin
    issue = {ACCS{1'b0}};
    left  = pend_reg;
    for (r = 0; r < RED_GROUPS; r = r + 1) begin
      slot_valid[r] = 1'b0;
      slot_acc[r]   = 2'd0;
      for (k = ACCS - 1; k >= 0; k = k - 1) begin
        if (left[k]) begin
          slot_valid[r] = 1'b1;
          slot_acc[r]   = k[1:0];
        end
      end
      if (slot_valid[r]) begin
        left[slot_acc[r]] = 1'b0;
        if (en) begin
          issue[slot_acc[r]] = 1'b1;
        end
      end
    end
  end

  assign in_ready = (pend_reg & ~issue) == {ACCS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= {ACCS{1'b0}};
    end else begin
      pend_reg <= (pend_reg & ~issue) | (in_take ? in_close : {ACCS{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      word_reg <= in_word;
      for (k = 0; k < ACCS; k = k + 1) begin
        acc_reg[k] <= acc_next[k];
      end
    end
  end

  genvar gr;

  generate
    for (gr = 0; gr < RED_GROUPS; gr = gr + 1) begin : g_red
      assign red_valid[gr] = slot_valid[gr];
      assign red_x[gr*WORD_SUM_W+:WORD_SUM_W] = acc_reg[slot_acc[gr]];
      assign red_tag[gr*TAG_W+:TAG_W] = {slot_acc[gr], word_reg};
    end
  endgenerate

endmodule
