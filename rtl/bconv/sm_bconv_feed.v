// Tile reader of the base converter. It walks the groups of a tile and, for
// every group, reads one word of each input limb through scratchpad port 6 and
// tags the returning data with its step. A group starts only when the output
// FIFO has room for the words it completes and the result chain has drained.
// On a flush a read that is waiting for its bank stays up until it is granted,
// as the port contract asks, and everything else is cleared at once.
module sm_bconv_feed #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // common unit parameter, no address lives here
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40,
    /* verilator lint_on UNUSEDPARAM */
    parameter STEP_W = 6,
    parameter M_W = 5,
    parameter SLICE_W = 1,
    parameter GROUP_W = 7,
    parameter CREDITS = 16,
    parameter CREDIT_W = 5
) (
    input clk,
    input rst_n,
    input flush,

    // pass shape
    input                run,
    input [  STEP_W-1:0] cfg_steps,
    input [     M_W-1:0] cfg_entries,
    input [  STEP_W-1:0] cfg_gap,
    input [LOGN_MAX-4:0] cfg_tile_words,
    input [ GROUP_W-1:0] cfg_group_last,

    // tile handshake with the pass control
    input                 tile_go,
    input  [         3:0] tile_slot,
    input  [LOGN_MAX-4:0] tile_base,
    output                tile_start,
    output                tile_end,

    // output FIFO entries freed
    input credit_ret,

    // scratchpad port 6
    output                tin_req_valid,
    input                 tin_req_ready,
    output [         3:0] tin_req_slot,
    output [LOGN_MAX-4:0] tin_req_word,

    // returning words with their step
    output               beat_valid,
    output [SLICE_W-1:0] beat_slice,
    output [ STEP_W-1:0] beat_step,
    output               beat_first,
    output               beat_last,
    output               busy
);

  // The shared definitions carry constants and helpers this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam DESC_W = SLICE_W + STEP_W + 2;
  localparam [SLICE_W-1:0] SLICE_LAST = {SLICE_W{1'b1}};

  reg in_tile_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [WIDX_W-1:0] base_reg;
  reg req_valid_reg;
  reg [STEP_W-1:0] step_reg;
  reg [GROUP_W-1:0] group_reg;
  reg [WIDX_W-1:0] word_reg;
  reg [STEP_W-1:0] gap_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg tile_start_reg;
  reg tile_end_reg;

  // read return alignment
  reg [SPAD_RD_LAT-1:0] rd_valid_reg;
  reg [DESC_W-1:0] rd_desc_reg[0:SPAD_RD_LAT-1];

  wire accept = req_valid_reg && tin_req_ready;
  wire clear = flush && (!req_valid_reg || tin_req_ready);
  wire step_last = (step_reg == cfg_steps - 1'b1);
  wire group_end = accept && step_last;
  wire tile_last = (group_reg == cfg_group_last);
  wire [GROUP_W-1:0] group_next = group_reg + 1'b1;
  wire [WIDX_W-1:0] next_word = base_reg | {
    {(WIDX_W - GROUP_W + SLICE_W) {1'b0}}, group_next[GROUP_W-1:SLICE_W]
  };
  wire [CREDIT_W-1:0] group_credit = {{(CREDIT_W - M_W) {1'b0}}, cfg_entries};

  // a group that completes words needs n'/2 free FIFO entries
  wire need_now = (group_reg[SLICE_W-1:0] == SLICE_LAST);
  wire need_next = (group_next[SLICE_W-1:0] == SLICE_LAST);
  wire credit_now = !need_now || (credit_reg >= group_credit);
  wire credit_next = !need_next || (credit_reg >= group_credit);

  wire tile_free = !in_tile_reg || (group_end && tile_last);
  wire take_tile = run && tile_free && tile_go && !tile_start_reg;
  wire chain_next = (!tile_last || take_tile) && (cfg_gap == {STEP_W{1'b0}}) && credit_next;
  wire                 start_now = in_tile_reg && !req_valid_reg &&
                                   (gap_reg <= {{(STEP_W-1){1'b0}}, 1'b1}) && credit_now;
  wire start_group = (group_end && chain_next) || start_now;
  wire start_need = group_end ? need_next : need_now;

  integer k;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_tile_reg    <= 1'b0;
      slot_reg       <= SLOT_TILE_IN0[SLOT_W-1:0];
      req_valid_reg  <= 1'b0;
      step_reg       <= {STEP_W{1'b0}};
      group_reg      <= {GROUP_W{1'b0}};
      word_reg       <= {WIDX_W{1'b0}};
      gap_reg        <= {STEP_W{1'b0}};
      tile_start_reg <= 1'b0;
      tile_end_reg   <= 1'b0;
    end else begin
      tile_start_reg <= take_tile;
      tile_end_reg   <= group_end && tile_last;

      // gap after a group so that the result chain can drain
      if (group_end) begin
        gap_reg <= chain_next ? {STEP_W{1'b0}} : cfg_gap;
      end else if (!req_valid_reg && gap_reg != {STEP_W{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end

      if (accept && !step_last) begin
        step_reg <= step_reg + 1'b1;
        word_reg <= word_reg + cfg_tile_words;
      end else if (group_end) begin
        step_reg <= {STEP_W{1'b0}};
        if (tile_last) begin
          in_tile_reg <= 1'b0;
        end else begin
          group_reg <= group_next;
          word_reg  <= next_word;
        end
      end

      // the next tile may follow the last group of a tile at once
      if (take_tile) begin
        in_tile_reg <= 1'b1;
        slot_reg    <= tile_slot;
        base_reg    <= tile_base;
        group_reg   <= {GROUP_W{1'b0}};
        step_reg    <= {STEP_W{1'b0}};
        word_reg    <= tile_base;
      end

      if (start_group) begin
        req_valid_reg <= 1'b1;
      end else if (group_end) begin
        req_valid_reg <= 1'b0;
      end
    end
  end

  // output FIFO credits
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      credit_reg <= CREDITS[CREDIT_W-1:0];
    end else begin
      credit_reg <= credit_reg + {{(CREDIT_W-1){1'b0}}, credit_ret} -
                    ((start_group && start_need) ? group_credit : {CREDIT_W{1'b0}});
    end
  end

  // step of every accepted read, aligned with its data
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= {SPAD_RD_LAT{1'b0}};
    end else begin
      rd_valid_reg <= {rd_valid_reg[SPAD_RD_LAT-2:0], accept};
    end
  end

  always @(posedge clk) begin
    rd_desc_reg[0] <= {group_reg[SLICE_W-1:0], step_reg, step_reg == {STEP_W{1'b0}}, step_last};
    for (k = 1; k < SPAD_RD_LAT; k = k + 1) begin
      rd_desc_reg[k] <= rd_desc_reg[k-1];
    end
  end

  assign tile_start = tile_start_reg;
  assign tile_end = tile_end_reg;
  assign tin_req_valid = req_valid_reg;
  assign tin_req_slot = slot_reg;
  assign tin_req_word = word_reg;

  assign beat_valid = rd_valid_reg[SPAD_RD_LAT-1];
  assign {beat_slice, beat_step, beat_first, beat_last} = rd_desc_reg[SPAD_RD_LAT-1];
  assign busy = |rd_valid_reg;

endmodule
