// AXI4-Lite and AXI4 protocol checks at the sm_top ports
module sm_tb_chk #(
    parameter int AXI_DATA_W = 256,
    parameter int AXI_ADDR_W = 40,
    parameter int AXI_ID_W   = 5
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,

    input logic [    AXI_ID_W-1:0] m_axi_awid,
    input logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic [             2:0] m_axi_awsize,
    input logic [             1:0] m_axi_awburst,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [  AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic [    AXI_ID_W-1:0] m_axi_bid,
    input logic [             1:0] m_axi_bresp,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_bready,
    input logic [    AXI_ID_W-1:0] m_axi_arid,
    input logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [             7:0] m_axi_arlen,
    input logic [             2:0] m_axi_arsize,
    input logic [             1:0] m_axi_arburst,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [    AXI_ID_W-1:0] m_axi_rid,
    input logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input logic [             1:0] m_axi_rresp,
    input logic                    m_axi_rlast,
    input logic                    m_axi_rvalid,
    input logic                    m_axi_rready
);

  localparam int BYTES = AXI_DATA_W / 8;
  localparam logic [2:0] SIZE = 3'($clog2(BYTES));
  localparam int MAX_OUTSTANDING = 32;
  localparam int IDS = 1 << AXI_ID_W;

  wire  axil_aw_hs = s_axil_awvalid && s_axil_awready;
  wire  axil_w_hs = s_axil_wvalid && s_axil_wready;
  wire  axil_b_hs = s_axil_bvalid && s_axil_bready;
  wire  axil_ar_hs = s_axil_arvalid && s_axil_arready;
  wire  axil_r_hs = s_axil_rvalid && s_axil_rready;
  wire  aw_hs = m_axi_awvalid && m_axi_awready;
  wire  w_hs = m_axi_wvalid && m_axi_wready;
  wire  b_hs = m_axi_bvalid && m_axi_bready;
  wire  ar_hs = m_axi_arvalid && m_axi_arready;
  wire  r_hs = m_axi_rvalid && m_axi_rready;

  // Reset is synchronous, so outputs only go quiet from the second edge
  // that samples rst_n low. The first cycle out of reset may carry a
  // transfer again. The flop starts clear because the bench starts from
  // random state and the first edge may not check the outputs yet.
  logic reset_q = 1'b0;
  always @(posedge clk) reset_q <= !rst_n;

  // open transfers
  int unsigned axil_aw_open;
  int unsigned axil_w_open;
  int unsigned axil_ar_open;
  int unsigned rd_open;
  int unsigned wr_open;
  int unsigned rd_id_open      [IDS];
  int unsigned wr_id_open      [IDS];

  // write burst lengths, paired in order
  int unsigned aw_beats        [  $];
  int unsigned w_beats         [  $];
  int unsigned w_count;
  bit          w_last_known;
  bit          w_last_expected;
  bit          pair_event;
  int unsigned pair_aw_beats;
  int unsigned pair_w_beats;

  always @(posedge clk) begin
    pair_event <= 1'b0;
    if (!rst_n) begin
      axil_aw_open <= 0;
      axil_w_open <= 0;
      axil_ar_open <= 0;
      rd_open <= 0;
      wr_open <= 0;
      for (int i = 0; i < IDS; i++) begin
        rd_id_open[i] <= 0;
        wr_id_open[i] <= 0;
      end
      aw_beats.delete();
      w_beats.delete();
      w_count = 0;
      w_last_known <= 1'b0;
    end else begin
      axil_aw_open <= axil_aw_open + 32'(axil_aw_hs) - 32'(axil_b_hs);
      axil_w_open <= axil_w_open + 32'(axil_w_hs) - 32'(axil_b_hs);
      axil_ar_open <= axil_ar_open + 32'(axil_ar_hs) - 32'(axil_r_hs);
      rd_open <= rd_open + 32'(ar_hs) - 32'(r_hs && m_axi_rlast);
      wr_open <= wr_open + 32'(aw_hs) - 32'(b_hs);
      for (int i = 0; i < IDS; i++) begin
        rd_id_open[i] <= rd_id_open[i] + 32'(ar_hs && m_axi_arid == AXI_ID_W'(i))
                         - 32'(r_hs && m_axi_rlast && m_axi_rid == AXI_ID_W'(i));
        wr_id_open[i] <= wr_id_open[i] + 32'(aw_hs && m_axi_awid == AXI_ID_W'(i))
                         - 32'(b_hs && m_axi_bid == AXI_ID_W'(i));
      end
      if (aw_hs) aw_beats.push_back(int'(m_axi_awlen) + 1);
      if (w_hs) begin
        w_count++;
        if (m_axi_wlast) begin
          w_beats.push_back(w_count);
          w_count = 0;
        end
      end
      if (aw_beats.size() != 0 && w_beats.size() != 0) begin
        pair_event <= 1'b1;
        pair_aw_beats <= aw_beats.pop_front();
        pair_w_beats <= w_beats.pop_front();
      end
      // with no finished data burst waiting, the data in flight belongs to
      // the oldest open address
      w_last_known <= aw_beats.size() != 0 && w_beats.size() == 0;
      w_last_expected <= aw_beats.size() != 0 && w_count + 1 == aw_beats[0];
    end
  end

  // nothing driven in reset
  a_reset_axil_awvalid :
  assert property (@(posedge clk) reset_q && !rst_n |-> !s_axil_awvalid);
  a_reset_axil_wvalid :
  assert property (@(posedge clk) reset_q && !rst_n |-> !s_axil_wvalid);
  a_reset_axil_arvalid :
  assert property (@(posedge clk) reset_q && !rst_n |-> !s_axil_arvalid);
  a_reset_axil_bvalid :
  assert property (@(posedge clk) reset_q && !rst_n |-> !s_axil_bvalid);
  a_reset_axil_rvalid :
  assert property (@(posedge clk) reset_q && !rst_n |-> !s_axil_rvalid);
  a_reset_axil_awready :
  assert property (@(posedge clk) reset_q && !rst_n |-> !s_axil_awready);
  a_reset_axil_wready :
  assert property (@(posedge clk) reset_q && !rst_n |-> !s_axil_wready);
  a_reset_axil_arready :
  assert property (@(posedge clk) reset_q && !rst_n |-> !s_axil_arready);
  a_reset_awvalid :
  assert property (@(posedge clk) reset_q && !rst_n |-> !m_axi_awvalid);
  a_reset_wvalid :
  assert property (@(posedge clk) reset_q && !rst_n |-> !m_axi_wvalid);
  a_reset_arvalid :
  assert property (@(posedge clk) reset_q && !rst_n |-> !m_axi_arvalid);
  a_reset_bvalid :
  assert property (@(posedge clk) reset_q && !rst_n |-> !m_axi_bvalid);
  a_reset_rvalid :
  assert property (@(posedge clk) reset_q && !rst_n |-> !m_axi_rvalid);
  a_reset_bready :
  assert property (@(posedge clk) reset_q && !rst_n |-> !m_axi_bready);
  a_reset_rready :
  assert property (@(posedge clk) reset_q && !rst_n |-> !m_axi_rready);

  // AXI4-Lite valid held with stable payload
  a_axil_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_axil_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_axil_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_axil_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));
  a_axil_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // AXI4-Lite responses
  a_axil_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> axil_aw_open != 0 && axil_w_open != 0);
  a_axil_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> axil_ar_open != 0);
  a_axil_bresp :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> s_axil_bresp == 2'd0 || s_axil_bresp == 2'd2);
  a_axil_rresp :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> s_axil_rresp == 2'd0 || s_axil_rresp == 2'd2);

  // AXI4 valid held with stable payload
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bid
  ) && $stable(
      m_axi_bresp
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      m_axi_rid
  ) && $stable(
      m_axi_rdata
  ) && $stable(
      m_axi_rresp
  ) && $stable(
      m_axi_rlast
  ));

  // burst shape
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen <= 8'd15);
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen <= 8'd15);
  a_aw_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awsize == SIZE && m_axi_awburst == 2'd1);
  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize == SIZE && m_axi_arburst == 2'd1);
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr % BYTES == 0);
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr % BYTES == 0);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> 32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * BYTES <= 4096);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> 32'(m_axi_araddr[11:0]) + (32'(m_axi_arlen) + 1) * BYTES <= 4096);
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb);

  // WLAST on the last beat of its burst
  a_wlast_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_hs && w_last_known |-> m_axi_wlast == w_last_expected);
  a_w_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    pair_event |-> pair_aw_beats == pair_w_beats);

  // outstanding bursts and response IDs
  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rd_open <= MAX_OUTSTANDING);
  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) wr_open <= MAX_OUTSTANDING);
  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> rd_id_open[m_axi_rid] != 0);
  a_b_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> wr_id_open[m_axi_bid] != 0);

endmodule
