// Read engine. Bursts of the two transfer ports and of descriptor fetches
// share one round-robin issue point, and each takes an ID from a pool whose
// context says where its beats go. Beats may return in any order across IDs;
// they are registered, placed by their context (on a 128-bit bus the low half
// of a word waits in a per-ID RAM for its high half) and queued towards
// scratchpad port 0. rready is registered and follows a credit count of that
// queue, so it drops only when the queue could overflow.
module sm_dma_rd #(
    parameter AXI_DATA_W = 256,
    parameter AXI_ADDR_W = 40,
    parameter AXI_ID_W = 5,
    parameter XLEN_W = 12,
    parameter SLOT_W = 4,
    parameter WIDX_W = 11,
    parameter XTAG_W = 8,
    parameter WORD_W = 256,
    parameter BEAT_LOG2 = 5,
    parameter BPW_LOG2 = 0
) (
    input clk,
    input rst_n,
    input cancel,
    input open,

    // read transfers of ports 0 and 1
    input  [             1:0] x_push,
    output [             1:0] x_room,
    input  [2*AXI_ADDR_W-1:0] x_addr,
    input  [    2*XLEN_W-1:0] x_words,
    input  [    2*SLOT_W-1:0] x_slot,
    input  [    2*WIDX_W-1:0] x_word,
    input  [    2*XTAG_W-1:0] x_tag,
    output [             1:0] x_done,
    output [    2*XTAG_W-1:0] x_done_tag,

    // descriptor fetch
    input                   d_rd_valid,
    output                  d_rd_ready,
    input  [AXI_ADDR_W-1:0] d_rd_addr,
    output                  d_rdata_valid,
    output [    WORD_W-1:0] d_rdata,
    output                  d_rd_done,
    output                  d_rd_err,

    // AXI4 read channels
    output [  AXI_ID_W-1:0] m_axi_arid,
    output [AXI_ADDR_W-1:0] m_axi_araddr,
    output [           7:0] m_axi_arlen,
    output                  m_axi_arvalid,
    input                   m_axi_arready,
    input  [  AXI_ID_W-1:0] m_axi_rid,
    input  [AXI_DATA_W-1:0] m_axi_rdata,
    input  [           1:0] m_axi_rresp,
    input                   m_axi_rlast,
    input                   m_axi_rvalid,
    output                  m_axi_rready,

    // scratchpad port 0
    output              spin_req_valid,
    input               spin_req_ready,
    output [SLOT_W-1:0] spin_req_slot,
    output [WIDX_W-1:0] spin_req_word,
    output [WORD_W-1:0] spin_req_wdata,

    // error response seen on a beat
    output                  err_valid,
    output [AXI_ADDR_W-1:0] err_addr,
    output [           1:0] err_resp,
    output                  idle
);

  localparam AW = AXI_ADDR_W;
  localparam IDS = 1 << AXI_ID_W;
  localparam ENTS = 32;
  localparam ENT_W = 5;
  localparam CNT_W = AXI_ID_W + 2;
  localparam BLEN_W = 5;
  localparam [BLEN_W-1:0] DESC_BEATS = 2 << BPW_LOG2;
  localparam SPIN_LOG2 = 3;
  localparam [SPIN_LOG2:0] SPIN_DEPTH = 1 << SPIN_LOG2;
  localparam SPIN_W = ENT_W + 1 + SLOT_W + WIDX_W + WORD_W;
  localparam AR_W = AXI_ID_W + AW + BLEN_W;
  localparam SRC_DESC = 2;

  // ---------------------------------------------------------------------
  // burst sources

  wire [         1:0] gen_valid;
  wire [         1:0] gen_take;
  wire [    2*AW-1:0] gen_addr;
  wire [2*BLEN_W-1:0] gen_beats;
  wire [         1:0] gen_last;
  wire [         1:0] gen_open;
  wire [2*SLOT_W-1:0] gen_slot;
  wire [2*WIDX_W-1:0] gen_word;
  wire [2*XTAG_W-1:0] gen_tag;
  wire [ 2*ENT_W-1:0] gen_entry;
  wire [         1:0] gen_drop;
  wire [ 2*ENT_W-1:0] gen_drop_entry;
  wire [         1:0] gen_busy;
  wire                tab_avail;
  wire [   ENT_W-1:0] tab_pick;

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_port
      sm_dma_gen #(
          .AXI_ADDR_W(AW),
          .XLEN_W    (XLEN_W),
          .SLOT_W    (SLOT_W),
          .WIDX_W    (WIDX_W),
          .XTAG_W    (XTAG_W),
          .ENT_W     (ENT_W),
          .BEAT_LOG2 (BEAT_LOG2),
          .BPW_LOG2  (BPW_LOG2),
          .QUEUE_LOG2(1),
          .BLEN_W    (BLEN_W)
      ) u_gen (
          .clk            (clk),
          .rst_n          (rst_n),
          .cancel         (cancel),
          .in_valid       (x_push[p]),
          .in_ready       (x_room[p]),
          .in_addr        (x_addr[p*AW+:AW]),
          .in_words       (x_words[p*XLEN_W+:XLEN_W]),
          .in_slot        (x_slot[p*SLOT_W+:SLOT_W]),
          .in_word        (x_word[p*WIDX_W+:WIDX_W]),
          .in_tag         (x_tag[p*XTAG_W+:XTAG_W]),
          .burst_valid    (gen_valid[p]),
          .burst_take     (gen_take[p]),
          .burst_new_entry(tab_pick),
          .burst_addr     (gen_addr[p*AW+:AW]),
          .burst_beats    (gen_beats[p*BLEN_W+:BLEN_W]),
          .burst_last     (gen_last[p]),
          .burst_open     (gen_open[p]),
          .burst_slot     (gen_slot[p*SLOT_W+:SLOT_W]),
          .burst_word     (gen_word[p*WIDX_W+:WIDX_W]),
          .burst_tag      (gen_tag[p*XTAG_W+:XTAG_W]),
          .burst_entry    (gen_entry[p*ENT_W+:ENT_W]),
          .drop_valid     (gen_drop[p]),
          .drop_entry     (gen_drop_entry[p*ENT_W+:ENT_W]),
          .busy           (gen_busy[p])
      );
    end
  endgenerate

  // descriptor fetch, one at a time
  reg                   desc_pend_reg;
  reg                   desc_busy_reg;
  reg  [        AW-1:0] desc_addr_reg;
  reg                   desc_err_reg;
  reg                   desc_word_valid_reg;
  reg                   desc_word_last_reg;
  reg  [    WORD_W-1:0] desc_word_reg;
  reg                   desc_done_reg;

  wire                  desc_accept = d_rd_valid && d_rd_ready;

  // beat stage 0
  reg                   rready_reg;
  reg                   r0_valid_reg;
  reg  [  AXI_ID_W-1:0] r0_id_reg;
  reg  [AXI_DATA_W-1:0] r0_data_reg;
  reg  [           1:0] r0_resp_reg;
  reg                   r0_last_reg;
  wire                  id_free = r0_valid_reg && r0_last_reg;

  // ---------------------------------------------------------------------
  // burst issue

  wire                  pool_avail;
  wire [  AXI_ID_W-1:0] pool_pick;
  wire                  pool_all_free;
  wire                  ar_room;
  wire [           2:0] src_req;
  wire [           2:0] src_grant;

  wire [           1:0] gen_ok = gen_valid & {2{!cancel}} & ~(gen_open &{2{!tab_avail}});
  wire                  issue_ok = pool_avail && ar_room;

  assign src_req = {desc_pend_reg, gen_ok} & {3{issue_ok}};

  sm_dma_arb #(
      .N(3)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (src_req),
      .grant(src_grant)
  );

  wire              take = |src_req;
  wire              take_desc = src_grant[SRC_DESC];
  wire              take_gen = take && !take_desc;
  wire              sel = src_grant[1];
  wire [    AW-1:0] gen_sel_addr = sel ? gen_addr[AW+:AW] : gen_addr[0+:AW];
  wire [BLEN_W-1:0] gen_sel_beats = sel ? gen_beats[BLEN_W+:BLEN_W] : gen_beats[0+:BLEN_W];
  wire [    AW-1:0] sel_addr = take_desc ? desc_addr_reg : gen_sel_addr;
  wire [BLEN_W-1:0] sel_beats = take_desc ? DESC_BEATS : gen_sel_beats;
  wire              sel_open = sel ? gen_open[1] : gen_open[0];
  wire              sel_last = sel ? gen_last[1] : gen_last[0];
  wire [ ENT_W-1:0] gen_sel_entry = sel ? gen_entry[ENT_W+:ENT_W] : gen_entry[0+:ENT_W];
  wire [ ENT_W-1:0] sel_entry = sel_open ? tab_pick : gen_sel_entry;
  wire [SLOT_W-1:0] sel_slot = sel ? gen_slot[SLOT_W+:SLOT_W] : gen_slot[0+:SLOT_W];
  wire [WIDX_W-1:0] sel_word = sel ? gen_word[WIDX_W+:WIDX_W] : gen_word[0+:WIDX_W];
  wire [XTAG_W-1:0] sel_tag = sel ? gen_tag[XTAG_W+:XTAG_W] : gen_tag[0+:XTAG_W];

  assign gen_take = src_grant[1:0];

  sm_dma_pool #(
      .IDS (IDS),
      .ID_W(AXI_ID_W)
  ) u_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .avail     (pool_avail),
      .pick      (pool_pick),
      .take      (take),
      .free_valid(id_free),
      .free_id   (r0_id_reg),
      .all_free  (pool_all_free)
  );

  // transfer completion
  wire              tab_done;
  wire              tab_done_port;
  wire [XTAG_W-1:0] tab_done_tag;
  wire              tab_all_free;
  reg               retire_reg;
  reg  [ ENT_W-1:0] retire_entry_reg;

  sm_dma_xtab #(
      .XTAG_W(XTAG_W),
      .ENTS  (ENTS),
      .ENT_W (ENT_W),
      .CNT_W (CNT_W)
  ) u_xtab (
      .clk         (clk),
      .rst_n       (rst_n),
      .avail       (tab_avail),
      .pick        (tab_pick),
      .burst_valid (take_gen),
      .burst_open  (sel_open),
      .burst_entry (sel_entry),
      .burst_last  (sel_last),
      .burst_port  (sel),
      .burst_tag   (sel_tag),
      .drop_valid  (gen_drop),
      .drop_entry  (gen_drop_entry),
      .retire_valid(retire_reg),
      .retire_entry(retire_entry_reg),
      .done_valid  (tab_done),
      .done_port   (tab_done_port),
      .done_tag    (tab_done_tag),
      .all_free    (tab_all_free)
  );

  assign x_done     = {tab_done && tab_done_port, tab_done && !tab_done_port};
  assign x_done_tag = {2{tab_done_tag}};

  // address channel
  wire [  AR_W-1:0] ar_data;
  wire [BLEN_W-1:0] ar_len;

  /* verilator lint_off PINCONNECTEMPTY */
  // the occupancy count is not needed here
  sm_fifo #(
      .WIDTH     (AR_W),
      .DEPTH_LOG2(1)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (ar_room),
      .in_data  ({pool_pick, sel_addr, sel_beats - 1'b1}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {m_axi_arid, m_axi_araddr, ar_len} = ar_data;
  assign m_axi_arlen = {{(8 - BLEN_W) {1'b0}}, ar_len};

  // ---------------------------------------------------------------------
  // burst contexts

  reg               ctx_desc_reg                          [0:IDS-1];
  reg  [SLOT_W-1:0] ctx_slot_reg                          [0:IDS-1];
  reg  [WIDX_W-1:0] ctx_word_reg                          [0:IDS-1];
  reg               ctx_half_reg                          [0:IDS-1];
  reg  [ ENT_W-1:0] ctx_entry_reg                         [0:IDS-1];
  reg  [    AW-1:0] ctx_addr_reg                          [0:IDS-1];

  // ---------------------------------------------------------------------
  // beat stage 0: capture

  wire              r_accept = m_axi_rvalid && rready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r0_valid_reg <= 1'b0;
    end else begin
      r0_valid_reg <= r_accept;
    end
  end

  always @(posedge clk) begin
    if (r_accept) begin
      r0_id_reg   <= m_axi_rid;
      r0_data_reg <= m_axi_rdata;
      r0_resp_reg <= m_axi_rresp;
      r0_last_reg <= m_axi_rlast;
    end
  end

  // ---------------------------------------------------------------------
  // beat stage 1: context lookup

  wire              c_desc = ctx_desc_reg[r0_id_reg];
  wire [SLOT_W-1:0] c_slot = ctx_slot_reg[r0_id_reg];
  wire [WIDX_W-1:0] c_word = ctx_word_reg[r0_id_reg];
  wire              c_half = ctx_half_reg[r0_id_reg];
  wire [ ENT_W-1:0] c_entry = ctx_entry_reg[r0_id_reg];
  wire              c_error = r0_resp_reg[1];
  wire              word_done = (BPW_LOG2 == 0) || c_half;

  always @(posedge clk) begin
    if (take) begin
      ctx_desc_reg[pool_pick]  <= take_desc;
      ctx_slot_reg[pool_pick]  <= sel_slot;
      ctx_entry_reg[pool_pick] <= sel_entry;
      ctx_addr_reg[pool_pick]  <= sel_addr;
    end
  end

  // A new burst never takes the ID of a beat in stage 1, so the two writes
  // below always hit different entries.
  always @(posedge clk) begin
    if (take) begin
      ctx_word_reg[pool_pick] <= sel_word;
      ctx_half_reg[pool_pick] <= 1'b0;
    end
    if (r0_valid_reg) begin
      ctx_half_reg[r0_id_reg] <= !c_half;
      if (word_done) begin
        ctx_word_reg[r0_id_reg] <= c_word + 1'b1;
      end
    end
  end

  reg                  r1_valid_reg;
  reg                  r1_desc_reg;
  reg                  r1_last_reg;
  reg [    SLOT_W-1:0] r1_slot_reg;
  reg [    WIDX_W-1:0] r1_word_reg;
  reg [     ENT_W-1:0] r1_entry_reg;
  reg [AXI_DATA_W-1:0] r1_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= r0_valid_reg && word_done;
    end
  end

  always @(posedge clk) begin
    if (r0_valid_reg) begin
      r1_desc_reg  <= c_desc;
      r1_last_reg  <= r0_last_reg;
      r1_slot_reg  <= c_slot;
      r1_word_reg  <= c_word;
      r1_entry_reg <= c_entry;
      r1_data_reg  <= r0_data_reg;
    end
  end

  assign err_valid = r0_valid_reg && c_error;
  assign err_addr  = ctx_addr_reg[r0_id_reg];
  assign err_resp  = r0_resp_reg;

  // ---------------------------------------------------------------------
  // beat stage 2: word assembly

  wire [WORD_W-1:0] r1_word_data;

  generate
    if (BPW_LOG2 == 0) begin : g_full
      assign r1_word_data = r1_data_reg;
    end else begin : g_half
      wire [AXI_DATA_W-1:0] low_half;

      // low halves wait here for the high half of the same ID
      sm_ram_sp #(
          .WIDTH (AXI_DATA_W),
          .DEPTH (IDS),
          .ADDR_W(AXI_ID_W)
      ) u_low (
          .clk  (clk),
          .en   (r0_valid_reg),
          .we   (!c_half),
          .addr (r0_id_reg),
          .wdata(r0_data_reg),
          .rdata(low_half)
      );

      assign r1_word_data = {r1_data_reg, low_half};
    end
  endgenerate

  // descriptor words
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_word_valid_reg <= 1'b0;
      desc_done_reg       <= 1'b0;
    end else begin
      desc_word_valid_reg <= r1_valid_reg && r1_desc_reg;
      desc_done_reg       <= desc_word_valid_reg && desc_word_last_reg;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg && r1_desc_reg) begin
      desc_word_reg      <= r1_word_data;
      desc_word_last_reg <= r1_last_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_pend_reg <= 1'b0;
      desc_busy_reg <= 1'b0;
      desc_err_reg  <= 1'b0;
    end else begin
      if (desc_accept) begin
        desc_pend_reg <= 1'b1;
        desc_busy_reg <= 1'b1;
      end else if (take_desc) begin
        desc_pend_reg <= 1'b0;
      end else if (desc_done_reg) begin
        desc_busy_reg <= 1'b0;
      end
      if (desc_done_reg) begin
        desc_err_reg <= 1'b0;
      end else if (r0_valid_reg && c_desc && c_error) begin
        desc_err_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (desc_accept) begin
      desc_addr_reg <= d_rd_addr;
    end
  end

  assign d_rd_ready    = open && !desc_busy_reg;
  assign d_rdata_valid = desc_word_valid_reg;
  assign d_rdata       = desc_word_reg;
  assign d_rd_done     = desc_done_reg;
  assign d_rd_err      = desc_done_reg && desc_err_reg;

  // ---------------------------------------------------------------------
  // scratchpad queue

  /* verilator lint_off UNUSEDSIGNAL */
  // the credit count keeps the queue from overflowing, and the checker
  // asserts it on this signal
  wire              spin_room;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SPIN_W-1:0] spin_head;
  wire [ ENT_W-1:0] spin_entry;
  wire              spin_last;
  wire              spin_push = r1_valid_reg && !r1_desc_reg;
  wire              spin_pop = spin_req_valid && spin_req_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // space is tracked by the credit count below
  sm_fifo #(
      .WIDTH     (SPIN_W),
      .DEPTH_LOG2(SPIN_LOG2)
  ) u_spin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spin_push),
      .in_ready (spin_room),
      .in_data  ({r1_entry_reg, r1_last_reg, r1_slot_reg, r1_word_reg, r1_word_data}),
      .out_valid(spin_req_valid),
      .out_ready(spin_req_ready),
      .out_data (spin_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {spin_entry, spin_last, spin_req_slot, spin_req_word, spin_req_wdata} = spin_head;

  // The burst retires when its last word is taken by the scratchpad. The
  // event is registered to keep the scratchpad grant off the table update.
  reg spin_pop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_reg   <= 1'b0;
      spin_pop_reg <= 1'b0;
    end else begin
      retire_reg   <= spin_pop && spin_last;
      spin_pop_reg <= spin_pop;
    end
  end

  always @(posedge clk) begin
    retire_entry_reg <= spin_entry;
  end

  // ---------------------------------------------------------------------
  // rready credit
  // Every accepted beat holds one queue word until it is known not to need
  // one (a descriptor beat or a low half) or its word has left the queue.

  reg [SPIN_LOG2:0] reserved_reg;
  wire release_early = r0_valid_reg && (c_desc || !word_done);
  wire [SPIN_LOG2:0] reserved_next = reserved_reg + {{SPIN_LOG2{1'b0}}, r_accept} -
                                     {{SPIN_LOG2{1'b0}}, release_early} -
                                     {{SPIN_LOG2{1'b0}}, spin_pop_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {(SPIN_LOG2 + 1) {1'b0}};
      rready_reg   <= 1'b0;
    end else begin
      reserved_reg <= reserved_next;
      rready_reg   <= reserved_next < SPIN_DEPTH;
    end
  end

  assign m_axi_rready = rready_reg;

  assign idle = !(|gen_busy) && pool_all_free && tab_all_free && !r0_valid_reg &&
                !r1_valid_reg && !spin_req_valid && !m_axi_arvalid && !desc_busy_reg;

endmodule
