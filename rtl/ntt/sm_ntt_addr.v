// Word index of every lane for one read cycle of an NTT stage.
// Groups are visited in bit-reversed order, so the group field of the word
// index is the reversed high part of the cycle count. The lanes of one cycle
// differ in two index bits of different parity and therefore in bank.
module sm_ntt_addr #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // kept with the common unit parameter list that sm_defs.vh expects
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input  [                  LOGN_MAX-4:0] count,
    input                                   pair,
    input                                   l1pair,
    input  [                           3:0] shift,
    input  [                           3:0] pair_bit,
    input  [                           3:0] group_bit,
    input  [                  LOGN_MAX-4:0] inner_mask,
    input  [                           3:0] rev_shift,
    output [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] words
);

  // the shared definitions are included whole, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = (NTT_LANES == 4) ? 2 : (NTT_LANES == 2) ? 1 : 0;

  wire [WIDX_W-1:0] pair_source = count >> shift;
  wire [WIDX_W-1:0] inner_source = l1pair ? (count >> 1) : count;
  wire [WIDX_W-1:0] inner = inner_source & inner_mask;
  wire [WIDX_W-1:0] one_word = {{(WIDX_W - 1) {1'b0}}, 1'b1};

  genvar lane;
  generate
    for (lane = 0; lane < NTT_LANES; lane = lane + 1) begin : g_lane
      localparam [WIDX_W-1:0] LANE_BITS = lane;
      wire [WIDX_W-1:0] inword_source = (count << LANE_W) | LANE_BITS;
      wire [WIDX_W-1:0] source = pair ? pair_source : inword_source;
      reg [WIDX_W-1:0] reversed;
      integer bit_index;
      always @* begin
        for (bit_index = 0; bit_index < WIDX_W; bit_index = bit_index + 1) begin
          reversed[bit_index] = source[WIDX_W-1-bit_index];
        end
      end

      wire low_bit = (NTT_LANES == 1) ? count[0] : lane[0];
      wire high_bit = (NTT_LANES == 4) ? lane[1] : 1'b0;
      wire [WIDX_W-1:0] pair_bits = ({WIDX_W{low_bit}} & (one_word << pair_bit)) |
                                    ({WIDX_W{high_bit}} & (one_word << group_bit));
      wire [WIDX_W-1:0] word = (reversed >> rev_shift) |
                               (pair ? (inner | pair_bits) : {WIDX_W{1'b0}});

      assign words[lane*WIDX_W+:WIDX_W] = word;
    end
  endgenerate

endmodule
