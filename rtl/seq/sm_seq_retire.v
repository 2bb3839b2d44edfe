// Pass retirement. NTT, MAC and column passes in flight are kept in small
// FIFOs in the order their units accepted them, which is the order the units
// complete them. Each completion, and each limb transfer completion, is turned
// into writer and reader counts per slot for the scoreboard, and a column
// completion sets the ready bits of its output limbs.
module sm_seq_retire #(
    parameter SLOTS = 10,
    parameter LIMB_BITS = 8,
    parameter ROTATION = 0
) (
    input clk,
    input rst_n,
    input flush,
    input track,

    // accepted passes
    input                  ntt_fire,
    input  [          3:0] ntt_slot,
    output                 ntt_fl_ready,
    input                  mac_fire,
    input  [    SLOTS-1:0] mac_rd_mask,
    input  [    SLOTS-1:0] mac_wr_mask,
    output                 mac_fl_ready,
    input                  col_fire,
    input                  col_ws,
    input  [LIMB_BITS-1:0] col_lo,
    input  [LIMB_BITS-1:0] col_hi,
    output                 col_fl_ready,
    input                  auto_fire,
    input  [          3:0] auto_src,
    input  [          3:0] auto_dst,
    output                 auto_fl_ready,

    // completions
    input             ntt_done,
    input             mac_done,
    input             col_done,
    input             auto_done,
    input [SLOTS-1:0] ld_back,
    input [SLOTS-1:0] st_back,

    // scoreboard counts and workspace range
    output [  SLOTS*2-1:0] done_wr,
    output [  SLOTS*2-1:0] done_rd,
    output                 ws_set_range,
    output [LIMB_BITS-1:0] ws_set_lo,
    output [LIMB_BITS-1:0] ws_set_hi,
    output                 busy
);

  localparam RANGE_W = 1 + 2 * LIMB_BITS;

  wire               ntt_retire = track && ntt_done;
  wire               mac_retire = track && mac_done;
  wire               col_retire = track && col_done;

  wire               ntt_fl_valid;
  wire [        3:0] ntt_fl_slot;
  wire [        2:0] ntt_fl_count;
  wire               mac_fl_valid;
  wire [2*SLOTS-1:0] mac_fl_masks;
  wire [        2:0] mac_fl_count;
  wire               col_fl_valid;
  wire [RANGE_W-1:0] col_fl_range;
  wire [        2:0] col_fl_count;

  sm_fifo #(
      .WIDTH     (4),
      .DEPTH_LOG2(2)
  ) u_ntt_fl (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ntt_fire),
      .in_ready (ntt_fl_ready),
      .in_data  (ntt_slot),
      .out_valid(ntt_fl_valid),
      .out_ready(ntt_retire || flush),
      .out_data (ntt_fl_slot),
      .count    (ntt_fl_count)
  );

  sm_fifo #(
      .WIDTH     (2 * SLOTS),
      .DEPTH_LOG2(2)
  ) u_mac_fl (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mac_fire),
      .in_ready (mac_fl_ready),
      .in_data  ({mac_wr_mask, mac_rd_mask}),
      .out_valid(mac_fl_valid),
      .out_ready(mac_retire || flush),
      .out_data (mac_fl_masks),
      .count    (mac_fl_count)
  );

  sm_fifo #(
      .WIDTH     (RANGE_W),
      .DEPTH_LOG2(2)
  ) u_col_fl (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (col_fire),
      .in_ready (col_fl_ready),
      .in_data  ({col_hi, col_lo, col_ws}),
      .out_valid(col_fl_valid),
      .out_ready(col_retire || flush),
      .out_data (col_fl_range),
      .count    (col_fl_count)
  );

  wire       unused_fl = (|ntt_fl_count) || (|mac_fl_count) || (|col_fl_count);

  // automorphism passes: read the source slot, write the destination
  wire       auto_retire;
  wire       auto_fl_valid;
  wire [3:0] auto_fl_src;
  wire [3:0] auto_fl_dst;

  generate
    if (ROTATION != 0) begin : g_auto
      wire [2:0] auto_fl_count;

      sm_fifo #(
          .WIDTH     (8),
          .DEPTH_LOG2(2)
      ) u_auto_fl (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (auto_fire),
          .in_ready (auto_fl_ready),
          .in_data  ({auto_dst, auto_src}),
          .out_valid(auto_fl_valid),
          .out_ready(auto_retire || flush),
          .out_data ({auto_fl_dst, auto_fl_src}),
          .count    (auto_fl_count)
      );

      assign auto_retire = track && auto_done;
      wire unused_auto_fl = |auto_fl_count;
    end else begin : g_no_auto
      assign auto_fl_ready = 1'b0;
      assign auto_fl_valid = 1'b0;
      assign auto_fl_src   = 4'd0;
      assign auto_fl_dst   = 4'd0;
      assign auto_retire   = 1'b0;
      wire unused_auto = auto_fire || (|auto_src) || (|auto_dst) || auto_done;
    end
  endgenerate

  // completions per slot
  genvar gs;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot
      localparam [3:0] SLOT = gs;

      assign done_wr[2*gs+:2] = {1'b0, ld_back[gs]} +
                                {1'b0, ntt_retire && (ntt_fl_slot == SLOT)} +
                                {1'b0, mac_retire && mac_fl_masks[SLOTS+gs]} +
                                {1'b0, auto_retire && (auto_fl_dst == SLOT)};
      assign done_rd[2*gs+:2] = {1'b0, st_back[gs]} + {1'b0, mac_retire && mac_fl_masks[gs]} +
                                {1'b0, auto_retire && (auto_fl_src == SLOT)};
    end
  endgenerate

  assign ws_set_range = col_retire && col_fl_range[0];
  assign ws_set_lo    = col_fl_range[1+:LIMB_BITS];
  assign ws_set_hi    = col_fl_range[1+LIMB_BITS+:LIMB_BITS];
  assign busy         = ntt_fl_valid || mac_fl_valid || col_fl_valid || auto_fl_valid;

endmodule
