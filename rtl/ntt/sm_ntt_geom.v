// Stage geometry of one NTT transfer, decoded from log2 N, direction and
// the transfer's position in the pass. Pair stages combine words w and
// w + t/8, and in-word stages work inside each word. At odd log2 N the two
// in-word stages with t = 2 and t = 1 run fused in one transfer, so the pass
// has an even number of transfers and ends in the source slot. The second input
// selects which of the two fused stages the twiddle fields describe.
module sm_ntt_geom #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // kept with the common unit parameter list that sm_defs.vh expects
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input [4:0] logn,
    input       inverse,
    input [3:0] stage,
    input       second,

    output                last,
    output                fused,
    output                pair,
    output [         1:0] tcode,
    output [         1:0] tcode_second,
    output                const_twiddle,
    output                scale,
    output                gs,
    output                l1pair,
    output                l4e0,
    output [         3:0] shift,
    output [         3:0] pair_bit,
    output [         3:0] group_bit,
    output [LOGN_MAX-4:0] inner_mask,
    output [         3:0] rev_shift,
    output [LOGN_MAX-3:0] cycle_last,
    output [         3:0] run_log,
    output [LOGN_MAX-4:0] gate_mask,
    output [         3:0] a_index,
    output [         3:0] r_index,
    output [         3:0] half_index,
    output [         3:0] quarter_index,
    output                rd_alt,
    output                rd_lead3,
    output                lat12,
    output                lat15
);

  // the shared definitions are included whole, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] LANE_W = (NTT_LANES == 4) ? 4'd2 : (NTT_LANES == 2) ? 4'd1 : 4'd0;
  localparam [3:0] WIDX = WIDX_W[3:0];

  // log2 N is at most 14, so its top bit is never needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_logn = logn[4];
  /* verilator lint_on UNUSEDSIGNAL */

  // The fused transfer holds stages nw+1 and nw+2; the forward pass runs them
  // in that order and the inverse pass the other way round.
  wire [3:0] words_log = logn[3:0] - 4'd3;
  wire [3:0] stages = logn[3:0] - {3'd0, logn[0]};
  wire [3:0] geo_base = inverse ? (stages - 4'd1 - stage) : stage;
  assign fused = logn[0] && (geo_base == words_log + 4'd1);
  wire [3:0] geo = geo_base + {3'd0, fused && (second ^ inverse)};
  wire [3:0] e = words_log - 4'd1 - geo;

  assign last = (stage == stages - 4'd1);
  assign pair = (geo < words_log);
  assign tcode = geo[1:0] - words_log[1:0];
  assign tcode_second = inverse ? 2'd1 : 2'd2;
  assign const_twiddle = (geo == 4'd0);
  assign scale = inverse && (geo == 4'd0);
  assign gs = inverse;
  assign l1pair = (NTT_LANES == 1) && pair;
  assign l4e0 = (NTT_LANES == 4) && pair && (e == 4'd0);

  // address fields of pair stages
  reg [3:0] shift_value;
  reg [3:0] group_value;
  reg [3:0] inner_bits;
  always @* begin
    shift_value = 4'd0;
    group_value = 4'd0;
    inner_bits  = 4'd0;
    if (pair) begin
      if (NTT_LANES == 4) begin
        if (e == 4'd0) begin
          group_value = 4'd1;
        end else begin
          shift_value = e - 4'd1;
          group_value = e - 4'd1;
          inner_bits  = e - 4'd1;
        end
      end else if (NTT_LANES == 2) begin
        shift_value = e;
        inner_bits  = e;
      end else begin
        shift_value = e + 4'd1;
        inner_bits  = e;
      end
    end
  end

  function [WIDX_W:0] low_mask;
    input [3:0] width;
    integer i;
    begin
      for (i = 0; i <= WIDX_W; i = i + 1) begin
        low_mask[i] = (i < width);
      end
    end
  endfunction

  // a fused transfer reads on every other cycle
  wire [WIDX_W:0] inner_full = low_mask(inner_bits);
  wire [WIDX_W:0] run_full = low_mask(shift_value);
  wire [WIDX_W:0] cycles_single = low_mask(words_log - LANE_W);
  wire [WIDX_W:0] cycles_double = low_mask(words_log - LANE_W + 4'd1);
  wire [WIDX_W:0] cycles_full = fused ? cycles_double - 1'b1 : cycles_single;

  // the masks of word index fields stay below 2^WIDX_W
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_mask_top = inner_full[WIDX_W] | run_full[WIDX_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign shift = shift_value;
  assign pair_bit = pair ? e : 4'd0;
  assign group_bit = group_value;
  assign inner_mask = inner_full[WIDX_W-1:0];
  assign rev_shift = WIDX - words_log;
  assign cycle_last = cycles_full;
  assign run_log = shift_value;
  assign gate_mask = run_full[WIDX_W-1:0] & ~{{(WIDX_W - 2) {1'b0}}, 2'b11};

  // twiddle table indices, T[i] = root^(2^i)
  assign a_index = logn[3:0] - 4'd1 - geo;
  assign r_index = logn[3:0] - geo;
  assign half_index = logn[3:0] - 4'd1;
  assign quarter_index = logn[3:0] - 4'd2;

  assign rd_alt = stage[0];
  assign rd_lead3 = gs;
  assign lat12 = l1pair;
  assign lat15 = fused;

endmodule
