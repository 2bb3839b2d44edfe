// Write engine. Bursts of the two transfer ports and of record writes share
// one round-robin issue point, where each takes an ID and places its address
// on the AW queue and its word list on a job queue. The job queue drives
// reads on scratchpad port 1 (a record takes its word from a register
// instead), and the returning words fill a W queue that sends the beats of
// each burst in AW order, a burst never before its address has been
// accepted. B responses come back in any order and retire bursts by ID.
module sm_dma_wr #(
    parameter AXI_DATA_W = 256,
    parameter AXI_ADDR_W = 40,
    parameter AXI_ID_W = 5,
    parameter XLEN_W = 12,
    parameter SLOT_W = 4,
    parameter WIDX_W = 11,
    parameter XTAG_W = 8,
    parameter WORD_W = 256,
    parameter BEAT_LOG2 = 5,
    parameter BPW_LOG2 = 0,
    parameter RD_LAT = 3
) (
    input clk,
    input rst_n,
    input cancel,
    input hold,
    input open,

    // write transfers of ports 0 and 1
    input  [             1:0] x_push,
    output [             1:0] x_room,
    input  [2*AXI_ADDR_W-1:0] x_addr,
    input  [    2*XLEN_W-1:0] x_words,
    input  [    2*SLOT_W-1:0] x_slot,
    input  [    2*WIDX_W-1:0] x_word,
    input  [    2*XTAG_W-1:0] x_tag,
    output [             1:0] x_done,
    output [    2*XTAG_W-1:0] x_done_tag,

    // record write
    input                   d_wr_valid,
    output                  d_wr_ready,
    input  [AXI_ADDR_W-1:0] d_wr_addr,
    input  [    WORD_W-1:0] d_wr_data,
    output                  d_wr_done,
    output                  d_wr_err,

    // AXI4 write channels
    output [  AXI_ID_W-1:0] m_axi_awid,
    output [AXI_ADDR_W-1:0] m_axi_awaddr,
    output [           7:0] m_axi_awlen,
    output                  m_axi_awvalid,
    input                   m_axi_awready,
    output [AXI_DATA_W-1:0] m_axi_wdata,
    output                  m_axi_wlast,
    output                  m_axi_wvalid,
    input                   m_axi_wready,
    input  [  AXI_ID_W-1:0] m_axi_bid,
    input  [           1:0] m_axi_bresp,
    input                   m_axi_bvalid,
    output                  m_axi_bready,

    // scratchpad port 1
    output              spout_req_valid,
    input               spout_req_ready,
    output [SLOT_W-1:0] spout_req_slot,
    output [WIDX_W-1:0] spout_req_word,
    input               spout_rd_valid,
    input  [WORD_W-1:0] spout_rd_data,

    // error response seen on a write response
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
  localparam [BLEN_W-1:0] REC_BEATS = 1 << BPW_LOG2;
  localparam W_LOG2 = 3;
  localparam [W_LOG2:0] W_DEPTH = 1 << W_LOG2;
  localparam AWQ_W = AXI_ID_W + AW + BLEN_W;
  localparam JOB_W = 1 + SLOT_W + WIDX_W + BLEN_W;
  localparam WQ_W = 1 + WORD_W;
  localparam AHEAD_W = AXI_ID_W + 2;
  localparam SRC_REC = 2;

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

  // record write, one at a time
  reg                 rec_pend_reg;
  reg                 rec_busy_reg;
  reg  [      AW-1:0] rec_addr_reg;
  reg  [  WORD_W-1:0] rec_data_reg;
  reg                 rec_done_reg;
  reg                 rec_err_reg;

  wire                rec_accept = d_wr_valid && d_wr_ready;

  // response stage
  reg                 bready_reg;
  reg                 b0_valid_reg;
  reg  [AXI_ID_W-1:0] b0_id_reg;
  reg  [         1:0] b0_resp_reg;

  // ---------------------------------------------------------------------
  // burst issue

  wire                pool_avail;
  wire [AXI_ID_W-1:0] pool_pick;
  wire                pool_all_free;
  wire                aw_room;
  wire                job_room;
  wire [         2:0] src_req;
  wire [         2:0] src_grant;

  // no new transfer burst once an error is captured: sm_seq aborts a few
  // cycles later, and the output region must see no write after the error
  wire [         1:0] gen_ok = gen_valid & {2{!cancel && !hold}} & ~(gen_open &{2{!tab_avail}});
  wire                issue_ok = pool_avail && aw_room && job_room;

  assign src_req = {rec_pend_reg, gen_ok} & {3{issue_ok}};

  sm_dma_arb #(
      .N(3)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (src_req),
      .grant(src_grant)
  );

  wire              take = |src_req;
  wire              take_rec = src_grant[SRC_REC];
  wire              take_gen = take && !take_rec;
  wire              sel = src_grant[1];
  wire [    AW-1:0] gen_sel_addr = sel ? gen_addr[AW+:AW] : gen_addr[0+:AW];
  wire [BLEN_W-1:0] gen_sel_beats = sel ? gen_beats[BLEN_W+:BLEN_W] : gen_beats[0+:BLEN_W];
  wire [    AW-1:0] sel_addr = take_rec ? rec_addr_reg : gen_sel_addr;
  wire [BLEN_W-1:0] sel_beats = take_rec ? REC_BEATS : gen_sel_beats;
  wire [BLEN_W-1:0] sel_words = sel_beats >> BPW_LOG2;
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
      .free_valid(b0_valid_reg),
      .free_id   (b0_id_reg),
      .all_free  (pool_all_free)
  );

  // transfer completion
  wire              tab_done;
  wire              tab_done_port;
  wire [XTAG_W-1:0] tab_done_tag;
  wire              tab_all_free;
  wire              retire;
  wire [ ENT_W-1:0] retire_entry;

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
      .retire_valid(retire),
      .retire_entry(retire_entry),
      .done_valid  (tab_done),
      .done_port   (tab_done_port),
      .done_tag    (tab_done_tag),
      .all_free    (tab_all_free)
  );

  assign x_done     = {tab_done && tab_done_port, tab_done && !tab_done_port};
  assign x_done_tag = {2{tab_done_tag}};

  // address channel
  wire [ AWQ_W-1:0] aw_data;
  wire [BLEN_W-1:0] aw_len;

  /* verilator lint_off PINCONNECTEMPTY */
  // the occupancy count is not needed here
  sm_fifo #(
      .WIDTH     (AWQ_W),
      .DEPTH_LOG2(1)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (aw_room),
      .in_data  ({pool_pick, sel_addr, sel_beats - 1'b1}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {m_axi_awid, m_axi_awaddr, aw_len} = aw_data;
  assign m_axi_awlen = {{(8 - BLEN_W) {1'b0}}, aw_len};

  // burst contexts
  reg             ctx_rec_reg  [0:IDS-1];
  reg [ENT_W-1:0] ctx_entry_reg[0:IDS-1];
  reg [   AW-1:0] ctx_addr_reg [0:IDS-1];

  always @(posedge clk) begin
    if (take) begin
      ctx_rec_reg[pool_pick]   <= take_rec;
      ctx_entry_reg[pool_pick] <= sel_entry;
      ctx_addr_reg[pool_pick]  <= sel_addr;
    end
  end

  // ---------------------------------------------------------------------
  // word jobs

  wire              job_valid;
  wire              job_pop;
  wire [ JOB_W-1:0] job_head;
  wire              job_rec;
  wire [SLOT_W-1:0] job_slot;
  wire [WIDX_W-1:0] job_word;
  wire [BLEN_W-1:0] job_words;

  /* verilator lint_off PINCONNECTEMPTY */
  // the occupancy count is not needed here
  sm_fifo #(
      .WIDTH     (JOB_W),
      .DEPTH_LOG2(2)
  ) u_job (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (job_room),
      .in_data  ({take_rec, sel_slot, sel_word, sel_words}),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {job_rec, job_slot, job_word, job_words} = job_head;

  // scratchpad reads
  // A word takes a W queue credit when its request is loaded and returns it
  // when the word leaves the queue, so returning data always finds room.
  reg               req_valid_reg;
  reg  [SLOT_W-1:0] req_slot_reg;
  reg  [WIDX_W-1:0] req_word_reg;
  reg               req_last_reg;
  reg  [BLEN_W-1:0] job_off_reg;
  reg  [  W_LOG2:0] credit_reg;
  wire              wq_pop;

  wire              req_free = !req_valid_reg || spout_req_ready;
  wire              credit_ok = credit_reg < W_DEPTH;
  wire              job_last = (job_off_reg == job_words - 1'b1);
  wire              load_req = req_free && job_valid && !job_rec && credit_ok;
  wire              load_rec = !req_valid_reg && job_valid && job_rec && credit_ok;
  wire              req_accept = req_valid_reg && spout_req_ready;

  assign job_pop = (load_req && job_last) || load_rec;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      job_off_reg   <= {BLEN_W{1'b0}};
      credit_reg    <= {(W_LOG2 + 1) {1'b0}};
    end else begin
      if (load_req) begin
        req_valid_reg <= 1'b1;
        job_off_reg   <= job_last ? {BLEN_W{1'b0}} : job_off_reg + 1'b1;
      end else if (spout_req_ready) begin
        req_valid_reg <= 1'b0;
      end
      credit_reg <= credit_reg + {{W_LOG2{1'b0}}, load_req || load_rec} - {{W_LOG2{1'b0}}, wq_pop};
    end
  end

  always @(posedge clk) begin
    if (load_req) begin
      req_slot_reg <= job_slot;
      req_word_reg <= job_word + {{(WIDX_W - BLEN_W) {1'b0}}, job_off_reg};
      req_last_reg <= job_last;
    end
  end

  assign spout_req_valid = req_valid_reg;
  assign spout_req_slot  = req_slot_reg;
  assign spout_req_word  = req_word_reg;

  // Track each request through the scratchpad latency. A record word joins
  // the same line so that it lands in the W queue in job order.
  reg [RD_LAT-1:0] line_valid_reg;
  reg [RD_LAT-1:0] line_last_reg;
  reg [RD_LAT-1:0] line_rec_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= {RD_LAT{1'b0}};
    end else begin
      line_valid_reg <= {line_valid_reg[RD_LAT-2:0], req_accept || load_rec};
    end
  end

  always @(posedge clk) begin
    line_last_reg <= {line_last_reg[RD_LAT-2:0], load_rec || req_last_reg};
    line_rec_reg  <= {line_rec_reg[RD_LAT-2:0], load_rec};
  end

  wire              line_rec = line_valid_reg[RD_LAT-1] && line_rec_reg[RD_LAT-1];
  wire              wq_push = spout_rd_valid || line_rec;
  wire [WORD_W-1:0] wq_word = line_rec ? rec_data_reg : spout_rd_data;

  // ---------------------------------------------------------------------
  // W queue and beats

  wire              wq_valid;
  wire [  WQ_W-1:0] wq_head;
  wire              wq_last;
  wire [WORD_W-1:0] wq_data;

  /* verilator lint_off UNUSEDSIGNAL */
  // the credit count keeps the queue from overflowing, and the checker
  // asserts it on this signal
  wire              wq_room;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  // the occupancy count is not needed here
  sm_fifo #(
      .WIDTH     (WQ_W),
      .DEPTH_LOG2(W_LOG2)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_push),
      .in_ready (wq_room),
      .in_data  ({line_last_reg[RD_LAT-1], wq_word}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {wq_last, wq_data} = wq_head;

  reg                w_mid_reg;
  reg  [AHEAD_W-1:0] ahead_reg;
  wire               beat_high;
  wire               w_accept = m_axi_wvalid && m_axi_wready;

  generate
    if (BPW_LOG2 == 0) begin : g_full
      assign beat_high   = 1'b1;
      assign m_axi_wdata = wq_data;
    end else begin : g_half
      reg high_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          high_reg <= 1'b0;
        end else if (w_accept) begin
          high_reg <= !high_reg;
        end
      end

      assign beat_high   = high_reg;
      assign m_axi_wdata = high_reg ? wq_data[WORD_W-1:AXI_DATA_W] : wq_data[AXI_DATA_W-1:0];
    end
  endgenerate

  // A burst's data may go out once its address is queued, before AWREADY,
  // because AXI forbids making WVALID wait for the address handshake.
  assign m_axi_wvalid = wq_valid && (w_mid_reg || (ahead_reg != {AHEAD_W{1'b0}}));
  assign m_axi_wlast  = wq_last && beat_high;
  assign wq_pop       = w_accept && beat_high;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_mid_reg <= 1'b0;
      ahead_reg <= {AHEAD_W{1'b0}};
    end else begin
      if (w_accept) begin
        w_mid_reg <= !m_axi_wlast;
      end
      ahead_reg <= ahead_reg + {{(AHEAD_W - 1) {1'b0}}, take} -
                   {{(AHEAD_W - 1) {1'b0}}, w_accept && !w_mid_reg};
    end
  end

  // ---------------------------------------------------------------------
  // write responses

  wire b_accept = m_axi_bvalid && bready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg   <= 1'b0;
      b0_valid_reg <= 1'b0;
    end else begin
      bready_reg   <= 1'b1;
      b0_valid_reg <= b_accept;
    end
  end

  always @(posedge clk) begin
    if (b_accept) begin
      b0_id_reg   <= m_axi_bid;
      b0_resp_reg <= m_axi_bresp;
    end
  end

  wire c_rec = ctx_rec_reg[b0_id_reg];

  assign retire       = b0_valid_reg && !c_rec;
  assign retire_entry = ctx_entry_reg[b0_id_reg];
  assign err_valid    = b0_valid_reg && b0_resp_reg[1];
  assign err_addr     = ctx_addr_reg[b0_id_reg];
  assign err_resp     = b0_resp_reg;
  assign m_axi_bready = bready_reg;

  // record handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_pend_reg <= 1'b0;
      rec_busy_reg <= 1'b0;
      rec_done_reg <= 1'b0;
    end else begin
      if (rec_accept) begin
        rec_pend_reg <= 1'b1;
        rec_busy_reg <= 1'b1;
      end else if (take_rec) begin
        rec_pend_reg <= 1'b0;
      end else if (rec_done_reg) begin
        rec_busy_reg <= 1'b0;
      end
      rec_done_reg <= b0_valid_reg && c_rec;
    end
  end

  always @(posedge clk) begin
    if (rec_accept) begin
      rec_addr_reg <= d_wr_addr;
      rec_data_reg <= d_wr_data;
    end
    if (b0_valid_reg && c_rec) begin
      rec_err_reg <= b0_resp_reg[1];
    end
  end

  assign d_wr_ready = open && !rec_busy_reg;
  assign d_wr_done = rec_done_reg;
  assign d_wr_err = rec_done_reg && rec_err_reg;

  assign idle = !(|gen_busy) && pool_all_free && tab_all_free && !m_axi_awvalid &&
                !job_valid && !req_valid_reg && !(|line_valid_reg) && !wq_valid &&
                !w_mid_reg && !b0_valid_reg && !rec_busy_reg;

endmodule
