// Tile writer of the base converter. Residues arrive for two output limbs and
// one group of lanes per cycle. Groups that do not end a word are kept per limb
// until the last slice arrives. Full words then go in pairs through a FIFO in
// RAM and to scratchpad port 7 one at a time. A pulse marks the last word of
// every output tile. On a flush the FIFO is emptied, but only once a word that
// is waiting for its bank has been granted.
module sm_bconv_wr #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // common unit parameter, no address lives here
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40,
    /* verilator lint_on UNUSEDPARAM */
    parameter LANES = 4,
    parameter SLICE_W = 1,
    parameter PES = 17,
    parameter M_W = 5,
    parameter FIFO_LOG2 = 5,
    parameter TILE_OUT_W = 11,
    parameter BUF_W = 4
) (
    input clk,
    input rst_n,
    input flush,

    // pass shape
    input [       M_W-1:0] cfg_nout,
    input [           2:0] cfg_shift,
    input [  LOGN_MAX-9:0] cfg_tile_words_last,
    input [TILE_OUT_W-1:0] cfg_tile_out_last,
    input [     BUF_W-1:0] cfg_out_mask,
    input [           3:0] cfg_out_stride,

    // residues of outputs 2k and 2k + 1
    input                in_valid,
    input                in_odd,
    input [     M_W-1:0] in_k,
    input [LANES*32-1:0] in_res0,
    input [LANES*32-1:0] in_res1,

    // scratchpad port 7
    output                tout_req_valid,
    input                 tout_req_ready,
    output [         3:0] tout_req_slot,
    output [LOGN_MAX-4:0] tout_req_word,
    output [       255:0] tout_req_wdata,

    output pop,
    output tile_done
);

  // The shared definitions carry constants and helpers this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam SLICE_BITS = LANES * 32;
  localparam ASM_W = WORD_W - SLICE_BITS;
  localparam TW_W = LOGN_MAX - 8;
  localparam K_W = M_W - 1;
  localparam FIFO_W = BUF_W + 1 + TW_W + K_W + 2 * WORD_W;
  localparam [SLICE_W-1:0] SLICE_LAST = {SLICE_W{1'b1}};
  localparam PIDX_W = $clog2(PES);

  reg  [     ASM_W-1:0] asm_reg                                              [0:PES-1];
  reg  [   SLICE_W-1:0] slice_reg;
  reg  [      TW_W-1:0] tword_reg;
  reg  [     BUF_W-1:0] buf_reg;
  reg                   half_reg;
  reg  [TILE_OUT_W-1:0] written_reg;
  reg                   tile_done_reg;

  wire [       M_W-1:0] pairs_last = (cfg_nout - 1'b1) >> 1;
  wire                  group_end = in_valid && (in_k == pairs_last);
  wire                  word_end = (slice_reg == SLICE_LAST);
  wire                  push = in_valid && word_end;
  // builds with fewer outputs use the low bits of the limb index only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       M_W-1:0] m_even = {in_k[M_W-2:0], 1'b0};
  wire [       M_W-1:0] m_odd = {in_k[M_W-2:0], 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    PIDX_W-1:0] idx_even = m_even[PIDX_W-1:0];
  wire [    PIDX_W-1:0] idx_odd = m_odd[PIDX_W-1:0];
  wire [    WORD_W-1:0] data_even = {in_res0, asm_reg[idx_even]};
  wire [    WORD_W-1:0] data_odd = {in_res1, asm_reg[idx_odd]};
  wire                  clear = flush && (!tout_req_valid || tout_req_ready);
  wire                  fifo_rst_n = rst_n && !clear;
  wire                  out_valid;
  wire                  out_ready;
  // FIFO status is looked at by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  fifo_in_ready;
  wire [   FIFO_LOG2:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    FIFO_W-1:0] out_entry;
  wire [     BUF_W-1:0] out_buf;
  wire [    WIDX_W-1:0] out_base;
  wire                  out_odd;
  wire [      TW_W-1:0] out_tword;
  wire [       K_W-1:0] out_k;
  wire [       M_W-1:0] out_m;
  wire [    WIDX_W-1:0] out_limb_word;
  wire                  accept;

  // slices that do not end a word wait here
  always @(posedge clk) begin
    if (in_valid && !word_end) begin
      asm_reg[idx_even] <= data_even[WORD_W-1:SLICE_BITS];
      if (in_odd) begin
        asm_reg[idx_odd] <= data_odd[WORD_W-1:SLICE_BITS];
      end
    end
  end

  // slice, word and tile of the residues coming in
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      slice_reg <= {SLICE_W{1'b0}};
      tword_reg <= {TW_W{1'b0}};
      buf_reg   <= {BUF_W{1'b0}};
    end else if (group_end) begin
      slice_reg <= slice_reg + 1'b1;
      if (word_end) begin
        if (tword_reg == cfg_tile_words_last) begin
          tword_reg <= {TW_W{1'b0}};
          buf_reg   <= (buf_reg + 1'b1) & cfg_out_mask;
        end else begin
          tword_reg <= tword_reg + 1'b1;
        end
      end
    end
  end

  // one entry holds the words of outputs 2k and 2k + 1
  sm_ram_fifo #(
      .WIDTH     (FIFO_W),
      .DEPTH_LOG2(FIFO_LOG2)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  ({buf_reg, in_odd, tword_reg, in_k[K_W-1:0], data_odd, data_even}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_entry),
      .count    (fifo_count)
  );

  assign {out_buf, out_odd, out_tword, out_k} = out_entry[2*WORD_W+:FIFO_W-2*WORD_W];
  assign out_m = {out_k, half_reg};
  assign out_limb_word = {{(WIDX_W - M_W) {1'b0}}, out_m} << cfg_shift;
  assign out_base = {{(WIDX_W - BUF_W + 1) {1'b0}}, out_buf[BUF_W-1:1]} << cfg_out_stride;
  assign accept = out_valid && tout_req_ready;
  assign out_ready = tout_req_ready && (half_reg || !out_odd);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      half_reg <= 1'b0;
    end else if (accept) begin
      half_reg <= !half_reg && out_odd;
    end
  end

  // words written per tile
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      written_reg   <= {TILE_OUT_W{1'b0}};
      tile_done_reg <= 1'b0;
    end else begin
      tile_done_reg <= 1'b0;
      if (accept) begin
        if (written_reg == cfg_tile_out_last) begin
          written_reg   <= {TILE_OUT_W{1'b0}};
          tile_done_reg <= 1'b1;
        end else begin
          written_reg <= written_reg + 1'b1;
        end
      end
    end
  end

  assign tout_req_valid = out_valid;
  assign tout_req_slot  = (out_valid && out_buf[0]) ? SLOT_TILE_OUT1[3:0] : SLOT_TILE_OUT0[3:0];
  assign tout_req_word  = out_base | out_limb_word | {{(WIDX_W - TW_W) {1'b0}}, out_tword};
  assign tout_req_wdata = half_reg ? out_entry[WORD_W+:WORD_W] : out_entry[WORD_W-1:0];
  assign pop            = out_valid && out_ready;
  assign tile_done      = tile_done_reg;

endmodule
