// DMA engine between the AXI4 master and the scratchpad. Transfers from
// sm_seq (port 0) and sm_bconv (port 1) are queued per port and direction and
// cut into bursts of at most 16 beats that never cross a 4 KiB page. The read
// and write engines each keep 32 bursts in flight, one ID per burst, and also
// carry the descriptor fetches and record writes of sm_cmd.
module sm_dma #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_DATA_W = 256,
    parameter AXI_ADDR_W = 40,
    parameter AXI_ID_W = 5
) (
    input clk,
    input rst_n,

    // AXI4 master
    output [    AXI_ID_W-1:0] m_axi_awid,
    output [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output [             7:0] m_axi_awlen,
    output [             2:0] m_axi_awsize,
    output [             1:0] m_axi_awburst,
    output                    m_axi_awvalid,
    input                     m_axi_awready,
    output [  AXI_DATA_W-1:0] m_axi_wdata,
    output [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output                    m_axi_wlast,
    output                    m_axi_wvalid,
    input                     m_axi_wready,
    input  [    AXI_ID_W-1:0] m_axi_bid,
    input  [             1:0] m_axi_bresp,
    input                     m_axi_bvalid,
    output                    m_axi_bready,
    output [    AXI_ID_W-1:0] m_axi_arid,
    output [  AXI_ADDR_W-1:0] m_axi_araddr,
    output [             7:0] m_axi_arlen,
    output [             2:0] m_axi_arsize,
    output [             1:0] m_axi_arburst,
    output                    m_axi_arvalid,
    input                     m_axi_arready,
    input  [    AXI_ID_W-1:0] m_axi_rid,
    input  [  AXI_DATA_W-1:0] m_axi_rdata,
    input  [             1:0] m_axi_rresp,
    input                     m_axi_rlast,
    input                     m_axi_rvalid,
    output                    m_axi_rready,

    // limb and tile transfers, port 0 from sm_seq, port 1 from sm_bconv
    input  [               1:0] x_valid,
    output [               1:0] x_ready,
    input  [               1:0] x_write,
    input  [  2*AXI_ADDR_W-1:0] x_addr,
    input  [2*(LOGN_MAX-2)-1:0] x_words,
    input  [           2*4-1:0] x_slot,
    input  [2*(LOGN_MAX-3)-1:0] x_word,
    input  [           2*8-1:0] x_tag,
    output [               1:0] x_rd_done,
    output [           2*8-1:0] x_rd_done_tag,
    output [               1:0] x_wr_done,
    output [           2*8-1:0] x_wr_done_tag,

    // descriptor fetch and record write for sm_cmd
    input                   d_rd_valid,
    output                  d_rd_ready,
    input  [AXI_ADDR_W-1:0] d_rd_addr,
    output                  d_rdata_valid,
    output [         255:0] d_rdata,
    output                  d_rd_done,
    output                  d_rd_err,
    input                   d_wr_valid,
    output                  d_wr_ready,
    input  [AXI_ADDR_W-1:0] d_wr_addr,
    input  [         255:0] d_wr_data,
    output                  d_wr_done,
    output                  d_wr_err,

    // first error since the last clear, and abort
    input                   err_clear,
    output                  err_valid,
    output [AXI_ADDR_W-1:0] err_addr,
    output [           1:0] err_resp,
    output                  err_write,
    /* verilator lint_off SYMRSVDWORD */
    // port name fixed by the top level
    input                   abort,
    /* verilator lint_on SYMRSVDWORD */
    output                  idle,

    // scratchpad: port 0 writes read data in, port 1 reads write data out
    output                spin_req_valid,
    input                 spin_req_ready,
    output [         3:0] spin_req_slot,
    output [LOGN_MAX-4:0] spin_req_word,
    output [       255:0] spin_req_wdata,
    output                spout_req_valid,
    input                 spout_req_ready,
    output [         3:0] spout_req_slot,
    output [LOGN_MAX-4:0] spout_req_word,
    input                 spout_rd_valid,
    input  [       255:0] spout_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  // only a few of the shared definitions are used here, and the mapping
  // functions ignore bits of their arguments by design
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = AXI_ADDR_W;
  localparam BPW_LOG2 = (AXI_DATA_W < WORD_W) ? 1 : 0;
  localparam BEAT_LOG2 = (AXI_DATA_W < WORD_W) ? 4 : 5;
  localparam [2:0] AXI_SIZE = BEAT_LOG2;
  localparam [1:0] AXI_INCR = 2'b01;

  // Ports open one cycle after reset, so no transfer is taken while the
  // engines are still in reset.
  reg open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else begin
      open_reg <= 1'b1;
    end
  end

  // Transfer ports. Reads and writes have queues of their own, and a port is
  // ready when the queue of the offered direction has room, so a store is
  // not held up behind loads.
  wire [1:0] rd_room;
  wire [1:0] wr_room;
  wire       take_x = open_reg && !abort;

  assign x_ready = {2{take_x}} & ((x_write & wr_room) | (~x_write & rd_room));

  wire [   1:0] rd_push = x_valid & x_ready & ~x_write;
  wire [   1:0] wr_push = x_valid & x_ready & x_write;

  // engines
  wire          rd_err;
  wire [AW-1:0] rd_err_addr;
  wire [   1:0] rd_err_resp;
  wire          rd_idle;
  wire          wr_err;
  wire [AW-1:0] wr_err_addr;
  wire [   1:0] wr_err_resp;
  wire          wr_idle;

  // captured error, which also holds the write engine
  reg           err_valid_reg;

  sm_dma_rd #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_ID_W  (AXI_ID_W),
      .XLEN_W    (XLEN_W),
      .SLOT_W    (SLOT_W),
      .WIDX_W    (WIDX_W),
      .XTAG_W    (XTAG_W),
      .WORD_W    (WORD_W),
      .BEAT_LOG2 (BEAT_LOG2),
      .BPW_LOG2  (BPW_LOG2)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .cancel        (abort),
      .open          (open_reg),
      .x_push        (rd_push),
      .x_room        (rd_room),
      .x_addr        (x_addr),
      .x_words       (x_words),
      .x_slot        (x_slot),
      .x_word        (x_word),
      .x_tag         (x_tag),
      .x_done        (x_rd_done),
      .x_done_tag    (x_rd_done_tag),
      .d_rd_valid    (d_rd_valid),
      .d_rd_ready    (d_rd_ready),
      .d_rd_addr     (d_rd_addr),
      .d_rdata_valid (d_rdata_valid),
      .d_rdata       (d_rdata),
      .d_rd_done     (d_rd_done),
      .d_rd_err      (d_rd_err),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .spin_req_valid(spin_req_valid),
      .spin_req_ready(spin_req_ready),
      .spin_req_slot (spin_req_slot),
      .spin_req_word (spin_req_word),
      .spin_req_wdata(spin_req_wdata),
      .err_valid     (rd_err),
      .err_addr      (rd_err_addr),
      .err_resp      (rd_err_resp),
      .idle          (rd_idle)
  );

  sm_dma_wr #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_ID_W  (AXI_ID_W),
      .XLEN_W    (XLEN_W),
      .SLOT_W    (SLOT_W),
      .WIDX_W    (WIDX_W),
      .XTAG_W    (XTAG_W),
      .WORD_W    (WORD_W),
      .BEAT_LOG2 (BEAT_LOG2),
      .BPW_LOG2  (BPW_LOG2),
      .RD_LAT    (SPAD_RD_LAT)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cancel         (abort),
      .hold           (err_valid_reg),
      .open           (open_reg),
      .x_push         (wr_push),
      .x_room         (wr_room),
      .x_addr         (x_addr),
      .x_words        (x_words),
      .x_slot         (x_slot),
      .x_word         (x_word),
      .x_tag          (x_tag),
      .x_done         (x_wr_done),
      .x_done_tag     (x_wr_done_tag),
      .d_wr_valid     (d_wr_valid),
      .d_wr_ready     (d_wr_ready),
      .d_wr_addr      (d_wr_addr),
      .d_wr_data      (d_wr_data),
      .d_wr_done      (d_wr_done),
      .d_wr_err       (d_wr_err),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .spout_req_valid(spout_req_valid),
      .spout_req_ready(spout_req_ready),
      .spout_req_slot (spout_req_slot),
      .spout_req_word (spout_req_word),
      .spout_rd_valid (spout_rd_valid),
      .spout_rd_data  (spout_rd_data),
      .err_valid      (wr_err),
      .err_addr       (wr_err_addr),
      .err_resp       (wr_err_resp),
      .idle           (wr_idle)
  );

  // first error since the last clear
  // A read and a write error in the same cycle keep the read one.
  reg  [AW-1:0] err_addr_reg;
  reg  [   1:0] err_resp_reg;
  reg           err_write_reg;

  wire          err_seen = rd_err || wr_err;
  wire          err_take = err_seen && (!err_valid_reg || err_clear);

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else if (err_take) begin
      err_valid_reg <= 1'b1;
    end else if (err_clear) begin
      err_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (err_take) begin
      err_addr_reg  <= rd_err ? rd_err_addr : wr_err_addr;
      err_resp_reg  <= rd_err ? rd_err_resp : wr_err_resp;
      err_write_reg <= !rd_err;
    end
  end

  assign err_valid     = err_valid_reg;
  assign err_addr      = err_addr_reg;
  assign err_resp      = err_resp_reg;
  assign err_write     = err_write_reg;
  assign idle          = rd_idle && wr_idle;

  // fixed AXI fields
  assign m_axi_arsize  = AXI_SIZE;
  assign m_axi_arburst = AXI_INCR;
  assign m_axi_awsize  = AXI_SIZE;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_wstrb   = {(AXI_DATA_W / 8) {1'b1}};

endmodule
