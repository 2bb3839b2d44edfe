// Assertions of sm_dma, bound into every instance.
module sm_dma_chk #(
    parameter AXI_DATA_W = 256,
    parameter AXI_ADDR_W = 40,
    parameter AXI_ID_W = 5,
    parameter WIDX_W = 11,
    parameter XLEN_W = 12
) (
    input clk,
    input rst_n,

    // AXI4 master
    input [  AXI_ID_W-1:0] m_axi_awid,
    input [AXI_ADDR_W-1:0] m_axi_awaddr,
    input [           7:0] m_axi_awlen,
    input [           2:0] m_axi_awsize,
    input [           1:0] m_axi_awburst,
    input                  m_axi_awvalid,
    input                  m_axi_awready,
    input [AXI_DATA_W-1:0] m_axi_wdata,
    input                  m_axi_wlast,
    input                  m_axi_wvalid,
    input                  m_axi_wready,
    input                  m_axi_bready,
    input [  AXI_ID_W-1:0] m_axi_arid,
    input [AXI_ADDR_W-1:0] m_axi_araddr,
    input [           7:0] m_axi_arlen,
    input [           2:0] m_axi_arsize,
    input [           1:0] m_axi_arburst,
    input                  m_axi_arvalid,
    input                  m_axi_arready,
    input [  AXI_ID_W-1:0] m_axi_rid,
    input                  m_axi_rvalid,
    input                  m_axi_rready,
    input [  AXI_ID_W-1:0] m_axi_bid,
    input                  m_axi_bvalid,

    // unit ports
    input [           1:0] x_valid,
    input [           1:0] x_ready,
    input [           9:0] x_addr_low,
    input [  2*XLEN_W-1:0] x_words,
    input [           1:0] x_rd_done,
    input [           1:0] x_wr_done,
    input                  d_rd_valid,
    input                  d_rd_ready,
    input [           5:0] d_rd_addr_low,
    input                  d_rdata_valid,
    input                  d_rd_done,
    input                  d_wr_valid,
    input                  d_wr_ready,
    input [           4:0] d_wr_addr_low,
    input                  d_wr_done,
    input                  err_clear,
    input                  err_valid,
    input [AXI_ADDR_W-1:0] err_addr,
    input [           1:0] err_resp,
    input                  err_write,
    input                  abort,
    input                  idle,
    input                  spin_req_valid,
    input                  spin_req_ready,
    input [           3:0] spin_req_slot,
    input [    WIDX_W-1:0] spin_req_word,
    input [         255:0] spin_req_wdata,
    input                  spout_req_valid,
    input                  spout_req_ready,
    input [           3:0] spout_req_slot,
    input [    WIDX_W-1:0] spout_req_word,
    input                  spout_rd_valid,

    // internal state
    input [(1<<AXI_ID_W)-1:0] rd_ids_busy,
    input [(1<<AXI_ID_W)-1:0] wr_ids_busy,
    input                     spin_push,
    input                     spin_room,
    input [              3:0] spin_reserved,
    input                     wq_push,
    input                     wq_room,
    input [              3:0] wq_credit,
    input                     line_spad,
    input                     w_mid,
    input [     AXI_ID_W+1:0] aw_ahead,
    input                     rd_take,
    input                     rd_pool_avail,
    input                     wr_take,
    input                     wr_pool_avail,
    input                     desc_busy,
    input                     rec_busy
);

  localparam BEAT_BYTES = AXI_DATA_W / 8;
  localparam [2:0] SIZE = (AXI_DATA_W == 128) ? 3'd4 : 3'd5;
  localparam PAGE = 4096;

  // bytes from a burst's start to the end of its page
  function automatic bit in_page(input [11:0] offset, input [7:0] len);
    return ({20'd0, offset} + ({24'd0, len} + 32'd1) * BEAT_BYTES) <= PAGE;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // no VALID or READY in the cycle after a reset cycle
  a_reset_quiet :
  assert property (disable iff (1'b0)
    !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
               !m_axi_bready && (x_ready == 2'b00) && !d_rd_ready && !d_wr_ready &&
               !spin_req_valid && !spout_req_valid);

  // requests from the other units: held until taken or withdrawn by an
  // abort, whole words, at least one word per transfer
  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_port
      a_x_hold :
      assert property (x_valid[p] && !x_ready[p] |=> x_valid[p] || abort);
      a_x_shape :
      assert property (x_valid[p] |->
        x_addr_low[p*5+:5] == 5'd0 && x_words[p*XLEN_W+:XLEN_W] != '0);
    end
  endgenerate
  a_d_rd_shape :
  assert property (d_rd_valid |-> d_rd_addr_low == 6'd0);
  a_d_wr_shape :
  assert property (d_wr_valid |-> d_wr_addr_low == 5'd0);

  // AXI channels hold until accepted
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wlast, m_axi_wdata}
  ));

  // scratchpad requests hold until granted
  a_spin_hold :
  assert property (spin_req_valid && !spin_req_ready |=> spin_req_valid && $stable(
      {spin_req_slot, spin_req_word, spin_req_wdata}
  ));
  a_spout_hold :
  assert property (spout_req_valid && !spout_req_ready |=> spout_req_valid && $stable(
      {spout_req_slot, spout_req_word}
  ));

  // burst shape
  a_ar_shape :
  assert property (m_axi_arvalid |->
    m_axi_arlen < 8'd16 && m_axi_arsize == SIZE && m_axi_arburst == 2'b01 &&
    m_axi_araddr[$clog2(
      BEAT_BYTES
  )-1:0] == '0 && in_page(
      m_axi_araddr[11:0], m_axi_arlen
  ));
  a_aw_shape :
  assert property (m_axi_awvalid |->
    m_axi_awlen < 8'd16 && m_axi_awsize == SIZE && m_axi_awburst == 2'b01 &&
    m_axi_awaddr[$clog2(
      BEAT_BYTES
  )-1:0] == '0 && in_page(
      m_axi_awaddr[11:0], m_axi_awlen
  ));

  // IDs: a new burst takes a free ID, responses come for busy ones
  a_ar_id_free :
  assert property (rd_take |-> rd_pool_avail);
  a_aw_id_free :
  assert property (wr_take |-> wr_pool_avail);
  a_r_id_busy :
  assert property (m_axi_rvalid && m_axi_rready |-> rd_ids_busy[m_axi_rid]);
  a_b_id_busy :
  assert property (m_axi_bvalid && m_axi_bready |-> wr_ids_busy[m_axi_bid]);

  // W beats belong to a burst whose address is queued or sent
  a_w_after_aw :
  assert property (m_axi_wvalid |-> w_mid || (aw_ahead != '0));

  // queues never overflow, the credit counts say so
  a_spin_room :
  assert property (spin_push |-> spin_room);
  a_spin_credit :
  assert property (spin_reserved <= 4'd8);
  a_wq_room :
  assert property (wq_push |-> wq_room);
  a_wq_credit :
  assert property (wq_credit <= 4'd8);

  // scratchpad read data arrives when the latency line expects it
  a_spout_return :
  assert property (spout_rd_valid == line_spad);

  // abort closes the transfer ports
  a_abort_closed :
  assert property (abort |-> x_ready == 2'b00);

  // completions
  a_rd_done_one :
  assert property ($onehot0(x_rd_done));
  a_wr_done_one :
  assert property ($onehot0(x_wr_done));
  a_desc_word :
  assert property (d_rdata_valid |-> desc_busy);
  a_desc_done :
  assert property (d_rd_done |-> $past(d_rdata_valid) && desc_busy);
  a_rec_done :
  assert property (d_wr_done |-> rec_busy);

  // idle means nothing in flight
  a_idle_ids :
  assert property (idle |-> (rd_ids_busy == '0) && (wr_ids_busy == '0) &&
                                        !spin_req_valid && !spout_req_valid && !m_axi_wvalid &&
                                        !m_axi_arvalid && !m_axi_awvalid);

  // the captured error holds until cleared
  a_err_hold :
  assert property (err_valid && !err_clear |=> err_valid && $stable(
      {err_addr, err_resp, err_write}
  ));
  a_err_kind :
  assert property (err_valid |-> err_resp[1]);

  // coverage of the interesting cases
  c_rd_full :
  cover property (rd_ids_busy == '1);
  c_wr_full :
  cover property (wr_ids_busy == '1);
  c_abort_busy :
  cover property (abort && !idle);
  c_rready_low :
  cover property (rst_n && !m_axi_rready && m_axi_rvalid);
  c_both_done :
  cover property (x_rd_done != 2'b00 && x_wr_done != 2'b00);
  c_err_write :
  cover property (err_valid && err_write);
  c_offer_abort :
  cover property (abort && (x_valid != 2'b00));


  // test plan cover points
  c_reset_mid_traffic :
  cover property (disable iff (1'b0) rst_n && rd_ids_busy != '0 && wr_ids_busy != '0 ##1 !rst_n);
  c_desc_page_end :
  cover property (d_rd_valid && d_rd_ready && (&sm_dma.d_rd_addr[11:6]));
  c_record_page_end :
  cover property (d_wr_valid && d_wr_ready && (&sm_dma.d_wr_addr[11:5]));
  c_spad_hold_last_word :
  cover property (spin_req_valid && !spin_req_ready && sm_dma.u_rd.spin_last);



  // read beats of two IDs interleaved, and an ID taken again right after release
  wire r_fire = m_axi_rvalid && m_axi_rready;
  reg [AXI_ID_W-1:0] beat_id_reg;
  reg beat_open_reg;
  reg [AXI_ID_W-1:0] freed_id_reg;
  reg [3:0] since_free_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_open_reg  <= 1'b0;
      since_free_reg <= 4'hf;
    end else begin
      if (r_fire) begin
        beat_id_reg   <= m_axi_rid;
        beat_open_reg <= !sm_dma.m_axi_rlast;
      end
      if (r_fire && sm_dma.m_axi_rlast) begin
        freed_id_reg   <= m_axi_rid;
        since_free_reg <= 4'd0;
      end else if (since_free_reg != 4'hf) begin
        since_free_reg <= since_free_reg + 4'd1;
      end
    end
  end

  c_read_interleave :
  cover property (r_fire && beat_open_reg && m_axi_rid != beat_id_reg);
  c_read_id_reuse :
  cover property (m_axi_arvalid && m_axi_arready && since_free_reg != 4'hf &&
    m_axi_arid == freed_id_reg);

endmodule

bind sm_dma sm_dma_chk #(
    .AXI_DATA_W(AXI_DATA_W),
    .AXI_ADDR_W(AXI_ADDR_W),
    .AXI_ID_W  (AXI_ID_W),
    .WIDX_W    (LOGN_MAX - 3),
    .XLEN_W    (LOGN_MAX - 2)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_bid      (m_axi_bid),
    .m_axi_bvalid   (m_axi_bvalid),
    .x_valid        (x_valid),
    .x_ready        (x_ready),
    .x_addr_low     ({x_addr[AXI_ADDR_W+:5], x_addr[0+:5]}),
    .x_words        (x_words),
    .x_rd_done      (x_rd_done),
    .x_wr_done      (x_wr_done),
    .d_rd_valid     (d_rd_valid),
    .d_rd_ready     (d_rd_ready),
    .d_rd_addr_low  (d_rd_addr[5:0]),
    .d_rdata_valid  (d_rdata_valid),
    .d_rd_done      (d_rd_done),
    .d_wr_valid     (d_wr_valid),
    .d_wr_ready     (d_wr_ready),
    .d_wr_addr_low  (d_wr_addr[4:0]),
    .d_wr_done      (d_wr_done),
    .err_clear      (err_clear),
    .err_valid      (err_valid),
    .err_addr       (err_addr),
    .err_resp       (err_resp),
    .err_write      (err_write),
    .abort          (abort),
    .idle           (idle),
    .spin_req_valid (spin_req_valid),
    .spin_req_ready (spin_req_ready),
    .spin_req_slot  (spin_req_slot),
    .spin_req_word  (spin_req_word),
    .spin_req_wdata (spin_req_wdata),
    .spout_req_valid(spout_req_valid),
    .spout_req_ready(spout_req_ready),
    .spout_req_slot (spout_req_slot),
    .spout_req_word (spout_req_word),
    .spout_rd_valid (spout_rd_valid),
    .rd_ids_busy    (u_rd.u_pool.busy_reg),
    .wr_ids_busy    (u_wr.u_pool.busy_reg),
    .spin_push      (u_rd.spin_push),
    .spin_room      (u_rd.spin_room),
    .spin_reserved  (u_rd.reserved_reg),
    .wq_push        (u_wr.wq_push),
    .wq_room        (u_wr.wq_room),
    .wq_credit      (u_wr.credit_reg),
    .line_spad      (u_wr.line_valid_reg[SPAD_RD_LAT-1] && !u_wr.line_rec_reg[SPAD_RD_LAT-1]),
    .w_mid          (u_wr.w_mid_reg),
    .aw_ahead       (u_wr.ahead_reg),
    .rd_take        (u_rd.take),
    .rd_pool_avail  (u_rd.pool_avail),
    .wr_take        (u_wr.take),
    .wr_pool_avail  (u_wr.pool_avail),
    .desc_busy      (u_rd.desc_busy_reg),
    .rec_busy       (u_wr.rec_busy_reg)
);
