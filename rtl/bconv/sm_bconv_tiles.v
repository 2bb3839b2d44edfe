// Tile transfers of the base converter. Every tile of every limb is one
// transfer on DMA port 1, loads into the input buffers and stores from the
// output buffers, with stores first. A buffer is a power-of-two region of slot
// 10 or 11 (input) or 12 or 13 (output), so a slot holds as many tiles as
// fit, up to eight, and short tiles can be loaded far ahead of the feed.
module sm_bconv_tiles #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40,
    parameter STEP_W = 6,
    parameter M_W = 5,
    parameter SHIFT_W = 3,
    parameter BUF_W = 4
) (
    input clk,
    input rst_n,
    input flush,

    // pass
    input                  accept,
    input [AXI_ADDR_W-1:0] pass_in_base,
    input [AXI_ADDR_W-1:0] pass_out_base,
    input                  stream,
    input                  tiles_init,
    input [    STEP_W-1:0] cfg_steps,
    input [       M_W-1:0] cfg_nout,
    input [   SHIFT_W-1:0] cfg_shift,
    input [  LOGN_MAX-4:0] cfg_tile_words,

    // buffer shape
    output [BUF_W-1:0] cfg_out_mask,
    output [      3:0] cfg_out_stride,

    // feed handshake
    output                tile_go,
    output [         3:0] tile_slot,
    output [LOGN_MAX-4:0] tile_base,
    input                 feed_tile_start,
    input                 feed_tile_end,

    // writer has put the last word of a tile
    input  wr_tile_done,
    output all_stored,

    // transfers on DMA port 1
    output                  x_valid,
    input                   x_ready,
    output                  x_write,
    output [AXI_ADDR_W-1:0] x_addr,
    output [  LOGN_MAX-3:0] x_words,
    output [           3:0] x_slot,
    output [  LOGN_MAX-4:0] x_word,
    output [           7:0] x_tag,
    // the tag carries the buffer only, its upper bits come back as zero
    /* verilator lint_off UNUSEDSIGNAL */
    input                   x_rd_done,
    input  [           7:0] x_rd_done_tag,
    input                   x_wr_done,
    input  [           7:0] x_wr_done_tag
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The shared definitions carry constants and helpers this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam BUFS = 1 << BUF_W;
  localparam BUF_LOG_W = 3;
  localparam STRIDE_W = 4;
  localparam TILE_W = 6;
  localparam [TILE_W-1:0] TILE_COUNT = TILES;
  localparam [BUF_LOG_W-1:0] BUF_LOG_MAX = BUF_W;
  localparam [STRIDE_W:0] SLOT_LOG = WIDX_W[STRIDE_W:0];

  // pass addresses
  reg [AXI_ADDR_W-1:0] in_base_reg;
  reg [AXI_ADDR_W-1:0] out_base_reg;
  reg [AXI_ADDR_W-1:0] limb_bytes_reg;
  reg [AXI_ADDR_W-1:0] tile_bytes_reg;

  // buffer shape
  reg [STRIDE_W-1:0] in_stride_reg;
  reg [STRIDE_W-1:0] out_stride_reg;
  reg [BUF_LOG_W-1:0] in_log_reg;
  reg [BUF_LOG_W-1:0] out_log_reg;
  reg [BUF_W-1:0] in_mask_reg;
  reg [BUF_W-1:0] out_mask_reg;
  reg [TILE_W-1:0] in_bufs_reg;

  // tile bookkeeping
  reg [TILE_W-1:0] feed_tile_reg;
  reg [TILE_W-1:0] feed_done_reg;
  reg [TILE_W-1:0] stored_reg;
  reg [STEP_W-1:0] rd_cnt_reg[0:BUFS-1];
  reg [M_W-1:0] wr_cnt_reg[0:BUFS-1];
  reg [BUFS-1:0] out_free_reg;

  // tile loads
  reg [TILE_W-1:0] load_tile_reg;
  reg [STEP_W-1:0] load_limb_reg;
  reg [AXI_ADDR_W-1:0] load_tile_addr_reg;
  reg [AXI_ADDR_W-1:0] load_addr_reg;
  reg [WIDX_W-1:0] load_word_reg;

  // tile stores
  reg [TILE_W-1:0] store_pending_reg;
  reg [TILE_W-1:0] store_tile_reg;
  reg [M_W-1:0] store_limb_reg;
  reg [AXI_ADDR_W-1:0] store_tile_addr_reg;
  reg [AXI_ADDR_W-1:0] store_addr_reg;
  reg [WIDX_W-1:0] store_word_reg;

  // transfer request
  reg x_valid_reg;
  reg x_write_reg;
  reg [AXI_ADDR_W-1:0] x_addr_reg;
  reg [SLOT_W-1:0] x_slot_reg;
  reg [WIDX_W-1:0] x_word_reg;
  reg [BUF_W-1:0] x_buf_reg;

  integer k;

  // number of bits needed for value - 1
  function [STRIDE_W-1:0] ceil_log2;
    input [STEP_W-1:0] value;
    reg [STEP_W-1:0] top;
    integer b;
    begin
      top = value - 1'b1;
      ceil_log2 = {STRIDE_W{1'b0}};
      for (b = 0; b < STEP_W; b = b + 1) begin
        if (top[b]) begin
          ceil_log2 = b[STRIDE_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // buffers per direction: two slots of 2^(WIDX_W - stride) each, at most 2^BUF_W
  function [BUF_LOG_W-1:0] buf_log;
    input [STRIDE_W-1:0] stride;
    reg [STRIDE_W:0] room;
    begin
      room = SLOT_LOG - {1'b0, stride} + 1'b1;
      buf_log = (room > {2'b00, BUF_LOG_MAX}) ? BUF_LOG_MAX : room[BUF_LOG_W-1:0];
    end
  endfunction

  // first word of a buffer, from its index within the slot
  function [WIDX_W-1:0] buf_word;
    input [BUF_W-2:0] index;
    input [STRIDE_W-1:0] stride;
    begin
      buf_word = {{(WIDX_W - BUF_W + 1) {1'b0}}, index} << stride;
    end
  endfunction

  wire [BUF_W-1:0] feed_buf = feed_tile_reg[BUF_W-1:0] & in_mask_reg;
  wire [BUF_W-1:0] feed_obuf = feed_tile_reg[BUF_W-1:0] & out_mask_reg;
  wire [BUF_W-1:0] load_buf = load_tile_reg[BUF_W-1:0] & in_mask_reg;
  wire [BUF_W-1:0] store_buf = store_tile_reg[BUF_W-1:0] & out_mask_reg;
  wire [TILE_W-1:0] load_limit = feed_done_reg + in_bufs_reg;
  wire can_load = stream && (load_tile_reg != TILE_COUNT) && (load_tile_reg < load_limit);
  wire can_store = (store_pending_reg != {TILE_W{1'b0}});
  wire x_free = !x_valid_reg || x_ready;
  wire issue_store = x_free && can_store;
  wire issue_load = x_free && !can_store && can_load;
  wire load_last = (load_limb_reg == cfg_steps - 1'b1);
  wire store_last = (store_limb_reg == cfg_nout - 1'b1);
  wire [BUF_W-1:0] rd_done_buf = x_rd_done_tag[BUF_W-1:0];
  wire [BUF_W-1:0] wr_done_buf = x_wr_done_tag[BUF_W-1:0];
  wire wr_tile_stored = x_wr_done && (wr_cnt_reg[wr_done_buf] == cfg_nout - 1'b1);

  // buffer shape, stable from the block header on
  always @(posedge clk) begin
    in_stride_reg  <= ceil_log2(cfg_steps) + {1'b0, cfg_shift};
    out_stride_reg <= ceil_log2({1'b0, cfg_nout}) + {1'b0, cfg_shift};
    in_log_reg     <= buf_log(in_stride_reg);
    out_log_reg    <= buf_log(out_stride_reg);
    in_mask_reg    <= ({{(BUF_W - 1) {1'b0}}, 1'b1} << in_log_reg) - 1'b1;
    out_mask_reg   <= ({{(BUF_W - 1) {1'b0}}, 1'b1} << out_log_reg) - 1'b1;
    in_bufs_reg    <= {{(TILE_W - 1) {1'b0}}, 1'b1} << in_log_reg;
    limb_bytes_reg <= {{(AXI_ADDR_W - 1) {1'b0}}, 1'b1} << ({2'b00, cfg_shift} + 5'd10);
    tile_bytes_reg <= {{(AXI_ADDR_W - 1) {1'b0}}, 1'b1} << ({2'b00, cfg_shift} + 5'd5);
  end

  always @(posedge clk) begin
    if (accept) begin
      in_base_reg  <= pass_in_base;
      out_base_reg <= pass_out_base;
    end
  end

  // tile bookkeeping
  always @(posedge clk) begin
    if (!rst_n || flush || accept) begin
      feed_tile_reg <= {TILE_W{1'b0}};
      feed_done_reg <= {TILE_W{1'b0}};
      stored_reg    <= {TILE_W{1'b0}};
      for (k = 0; k < BUFS; k = k + 1) begin
        rd_cnt_reg[k] <= {STEP_W{1'b0}};
        wr_cnt_reg[k] <= {M_W{1'b0}};
      end
      out_free_reg <= {BUFS{1'b1}};
    end else begin
      if (feed_tile_start) begin
        feed_tile_reg           <= feed_tile_reg + 1'b1;
        rd_cnt_reg[feed_buf]    <= {STEP_W{1'b0}};
        out_free_reg[feed_obuf] <= 1'b0;
      end
      if (feed_tile_end) begin
        feed_done_reg <= feed_done_reg + 1'b1;
      end
      if (x_rd_done) begin
        rd_cnt_reg[rd_done_buf] <= rd_cnt_reg[rd_done_buf] + 1'b1;
      end
      if (x_wr_done) begin
        if (wr_tile_stored) begin
          wr_cnt_reg[wr_done_buf]   <= {M_W{1'b0}};
          out_free_reg[wr_done_buf] <= 1'b1;
          stored_reg                <= stored_reg + 1'b1;
        end else begin
          wr_cnt_reg[wr_done_buf] <= wr_cnt_reg[wr_done_buf] + 1'b1;
        end
      end
    end
  end

  // tile loads and stores
  always @(posedge clk) begin
    if (!rst_n || flush || accept) begin
      load_tile_reg     <= {TILE_W{1'b0}};
      load_limb_reg     <= {STEP_W{1'b0}};
      store_pending_reg <= {TILE_W{1'b0}};
      store_tile_reg    <= {TILE_W{1'b0}};
      store_limb_reg    <= {M_W{1'b0}};
    end else begin
      if (issue_load) begin
        if (load_last) begin
          load_limb_reg <= {STEP_W{1'b0}};
          load_tile_reg <= load_tile_reg + 1'b1;
        end else begin
          load_limb_reg <= load_limb_reg + 1'b1;
        end
      end
      if (issue_store) begin
        if (store_last) begin
          store_limb_reg <= {M_W{1'b0}};
          store_tile_reg <= store_tile_reg + 1'b1;
        end else begin
          store_limb_reg <= store_limb_reg + 1'b1;
        end
      end
      store_pending_reg <= store_pending_reg + {{(TILE_W - 1) {1'b0}}, wr_tile_done} -
                           {{(TILE_W - 1) {1'b0}}, issue_store && store_last};
    end
  end

  always @(posedge clk) begin
    if (tiles_init) begin
      load_tile_addr_reg  <= in_base_reg;
      load_addr_reg       <= in_base_reg;
      load_word_reg       <= {WIDX_W{1'b0}};
      store_tile_addr_reg <= out_base_reg;
      store_addr_reg      <= out_base_reg;
      store_word_reg      <= {WIDX_W{1'b0}};
    end else begin
      if (issue_load) begin
        if (load_last) begin
          load_tile_addr_reg <= load_tile_addr_reg + tile_bytes_reg;
          load_addr_reg      <= load_tile_addr_reg + tile_bytes_reg;
          load_word_reg      <= {WIDX_W{1'b0}};
        end else begin
          load_addr_reg <= load_addr_reg + limb_bytes_reg;
          load_word_reg <= load_word_reg + cfg_tile_words;
        end
      end
      if (issue_store) begin
        if (store_last) begin
          store_tile_addr_reg <= store_tile_addr_reg + tile_bytes_reg;
          store_addr_reg      <= store_tile_addr_reg + tile_bytes_reg;
          store_word_reg      <= {WIDX_W{1'b0}};
        end else begin
          store_addr_reg <= store_addr_reg + limb_bytes_reg;
          store_word_reg <= store_word_reg + cfg_tile_words;
        end
      end
    end
  end

  // transfer request, stores first
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      x_valid_reg <= 1'b0;
    end else if (x_free) begin
      x_valid_reg <= issue_store || issue_load;
    end
  end

  always @(posedge clk) begin
    if (issue_store) begin
      x_write_reg <= 1'b1;
      x_addr_reg  <= store_addr_reg;
      x_slot_reg  <= store_buf[0] ? SLOT_TILE_OUT1[SLOT_W-1:0] : SLOT_TILE_OUT0[SLOT_W-1:0];
      x_word_reg  <= buf_word(store_buf[BUF_W-1:1], out_stride_reg) | store_word_reg;
      x_buf_reg   <= store_buf;
    end else if (issue_load) begin
      x_write_reg <= 1'b0;
      x_addr_reg  <= load_addr_reg;
      x_slot_reg  <= load_buf[0] ? SLOT_TILE_IN1[SLOT_W-1:0] : SLOT_TILE_IN0[SLOT_W-1:0];
      x_word_reg  <= buf_word(load_buf[BUF_W-1:1], in_stride_reg) | load_word_reg;
      x_buf_reg   <= load_buf;
    end
  end

  assign cfg_out_mask = out_mask_reg;
  assign cfg_out_stride = out_stride_reg;

  assign tile_go        = (feed_tile_reg != TILE_COUNT) && (rd_cnt_reg[feed_buf] == cfg_steps) &&
                          out_free_reg[feed_obuf];
  assign tile_slot = feed_buf[0] ? SLOT_TILE_IN1[SLOT_W-1:0] : SLOT_TILE_IN0[SLOT_W-1:0];
  assign tile_base = buf_word(feed_buf[BUF_W-1:1], in_stride_reg);
  assign all_stored = (stored_reg == TILE_COUNT);

  assign x_valid = x_valid_reg;
  assign x_write = x_write_reg;
  assign x_addr = x_addr_reg;
  assign x_words = {{(XLEN_W - WIDX_W) {1'b0}}, cfg_tile_words};
  assign x_slot = x_slot_reg;
  assign x_word = x_word_reg;
  assign x_tag = {{(XTAG_W - BUF_W) {1'b0}}, x_buf_reg};

endmodule
