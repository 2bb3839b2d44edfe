// Transfer queue of one port and its burst splitter. The head transfer is cut
// into INCR bursts of min(16, beats left, beats to the next 4 KiB page). The
// length of the next burst is computed in the cycle after a load or a take,
// so one port offers a burst at most every other cycle.
module sm_dma_gen #(
    parameter AXI_ADDR_W = 40,
    parameter XLEN_W = 12,
    parameter SLOT_W = 4,
    parameter WIDX_W = 11,
    parameter XTAG_W = 8,
    parameter ENT_W = 5,
    parameter BEAT_LOG2 = 5,
    parameter BPW_LOG2 = 0,
    parameter QUEUE_LOG2 = 1,
    parameter BLEN_W = 5
) (
    input clk,
    input rst_n,
    input cancel,

    // transfer in
    input                   in_valid,
    output                  in_ready,
    input  [AXI_ADDR_W-1:0] in_addr,
    input  [    XLEN_W-1:0] in_words,
    input  [    SLOT_W-1:0] in_slot,
    input  [    WIDX_W-1:0] in_word,
    input  [    XTAG_W-1:0] in_tag,

    // next burst
    output                  burst_valid,
    input                   burst_take,
    input  [     ENT_W-1:0] burst_new_entry,
    output [AXI_ADDR_W-1:0] burst_addr,
    output [    BLEN_W-1:0] burst_beats,
    output                  burst_last,
    output                  burst_open,
    output [    SLOT_W-1:0] burst_slot,
    output [    WIDX_W-1:0] burst_word,
    output [    XTAG_W-1:0] burst_tag,
    output [     ENT_W-1:0] burst_entry,

    // transfer dropped by cancel after its first burst
    output             drop_valid,
    output [ENT_W-1:0] drop_entry,
    output             busy
);

  localparam BEATS_W = XLEN_W + BPW_LOG2;
  localparam PAGE_LOG2 = 12;
  localparam PAGE_W = PAGE_LOG2 - BEAT_LOG2 + 1;
  localparam [BEATS_W-1:0] MAX_BEATS = 16;
  localparam [BEATS_W-1:0] PAGE_BEATS = 1 << (PAGE_LOG2 - BEAT_LOG2);
  localparam Q_W = AXI_ADDR_W + XLEN_W + SLOT_W + WIDX_W + XTAG_W;

  // queue
  wire                  q_valid;
  wire                  q_ready;
  wire [       Q_W-1:0] q_data;
  wire [AXI_ADDR_W-1:0] q_addr;
  wire [    XLEN_W-1:0] q_words;
  wire [    SLOT_W-1:0] q_slot;
  wire [    WIDX_W-1:0] q_word;
  wire [    XTAG_W-1:0] q_tag;

  /* verilator lint_off PINCONNECTEMPTY */
  // the occupancy count is not needed here
  sm_fifo #(
      .WIDTH     (Q_W),
      .DEPTH_LOG2(QUEUE_LOG2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  ({in_addr, in_words, in_slot, in_word, in_tag}),
      .out_valid(q_valid),
      .out_ready(q_ready),
      .out_data (q_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {q_addr, q_words, q_slot, q_word, q_tag} = q_data;

  // splitter state
  reg active_reg;
  reg ready_reg;
  reg [AXI_ADDR_W-1:0] addr_reg;
  reg [BEATS_W-1:0] beats_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [WIDX_W-1:0] word_reg;
  reg [XTAG_W-1:0] tag_reg;
  reg [ENT_W-1:0] entry_reg;
  reg entry_valid_reg;
  reg [BLEN_W-1:0] len_reg;
  reg last_reg;

  wire load = !active_reg && q_valid && !cancel;
  wire calc = active_reg && !ready_reg && !cancel;
  wire take = burst_take && ready_reg;

  // next burst length
  // The page offset is narrower than the beat count at every build, so the
  // comparisons are done at the beat count width.
  wire [BEATS_W-1:0] page_offset = {
    {(BEATS_W - PAGE_W + 1) {1'b0}}, addr_reg[PAGE_LOG2-1:BEAT_LOG2]
  };
  wire [BEATS_W-1:0] page_left = PAGE_BEATS - page_offset;
  wire [BEATS_W-1:0] cap = (page_left < MAX_BEATS) ? page_left : MAX_BEATS;
  wire [BLEN_W-1:0] len_calc = (beats_reg < cap) ? beats_reg[BLEN_W-1:0] : cap[BLEN_W-1:0];
  wire last_calc = (beats_reg <= cap);

  // transfer length in beats
  wire [BEATS_W-1:0] q_beats;

  generate
    if (BPW_LOG2 == 0) begin : g_full
      assign q_beats = q_words;
    end else begin : g_half
      assign q_beats = {q_words, 1'b0};
    end
  endgenerate

  // burst advance
  wire [AXI_ADDR_W-1:0] addr_step = {{(AXI_ADDR_W - BLEN_W) {1'b0}}, len_reg} << BEAT_LOG2;
  wire [    WIDX_W-1:0] word_step = {{(WIDX_W - BLEN_W) {1'b0}}, len_reg} >> BPW_LOG2;
  wire [   BEATS_W-1:0] beats_step = {{(BEATS_W - BLEN_W) {1'b0}}, len_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      ready_reg       <= 1'b0;
      entry_valid_reg <= 1'b0;
    end else if (cancel) begin
      active_reg      <= 1'b0;
      ready_reg       <= 1'b0;
      entry_valid_reg <= 1'b0;
    end else if (load) begin
      active_reg      <= 1'b1;
      ready_reg       <= 1'b0;
      entry_valid_reg <= 1'b0;
    end else if (calc) begin
      ready_reg <= 1'b1;
    end else if (take) begin
      ready_reg       <= 1'b0;
      active_reg      <= !last_reg;
      entry_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      addr_reg  <= q_addr;
      beats_reg <= q_beats;
      slot_reg  <= q_slot;
      word_reg  <= q_word;
      tag_reg   <= q_tag;
    end else if (take) begin
      addr_reg  <= addr_reg + addr_step;
      beats_reg <= beats_reg - beats_step;
      word_reg  <= word_reg + word_step;
    end
    if (calc) begin
      len_reg  <= len_calc;
      last_reg <= last_calc;
    end
    if (take && !entry_valid_reg) begin
      entry_reg <= burst_new_entry;
    end
  end

  // a queue drains without issuing while cancel is high
  assign q_ready     = load || cancel;

  assign burst_valid = ready_reg;
  assign burst_addr  = addr_reg;
  assign burst_beats = len_reg;
  assign burst_last  = last_reg;
  assign burst_open  = !entry_valid_reg;
  assign burst_slot  = slot_reg;
  assign burst_word  = word_reg;
  assign burst_tag   = tag_reg;
  assign burst_entry = entry_reg;

  assign drop_valid  = cancel && active_reg && entry_valid_reg;
  assign drop_entry  = entry_reg;
  assign busy        = active_reg || q_valid;

endmodule
