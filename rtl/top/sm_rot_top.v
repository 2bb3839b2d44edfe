// Sulmona-FHE rotation engine. It is built from the units of the multiply
// engine with their rotation options, plus sm_auto, which applies the Galois
// automorphism to one limb per pass on a ninth scratchpad port. sm_seq runs
// the ROTATE program and drives sm_auto like the other compute units.
module sm_rot_top #(
    parameter BUTTERFLIES = 16,
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter AXI_DATA_W = 256,
    parameter AXI_ADDR_W = 40,
    parameter AXI_ID_W = 5
) (
    input clk,
    input rst_n,

    // AXI4-Lite register slave
    input  [15:0] s_axil_awaddr,
    input         s_axil_awvalid,
    output        s_axil_awready,
    input  [31:0] s_axil_wdata,
    input  [ 3:0] s_axil_wstrb,
    input         s_axil_wvalid,
    output        s_axil_wready,
    output [ 1:0] s_axil_bresp,
    output        s_axil_bvalid,
    input         s_axil_bready,
    input  [15:0] s_axil_araddr,
    input         s_axil_arvalid,
    output        s_axil_arready,
    output [31:0] s_axil_rdata,
    output [ 1:0] s_axil_rresp,
    output        s_axil_rvalid,
    input         s_axil_rready,

    // AXI4 memory master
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

    output irq
);

  // the top uses a few of the shared definitions, and the mapping functions
  // ignore bits of their arguments by design
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = AXI_ADDR_W;
  localparam CLIENTS = PORT_AUTO + 1;

  // descriptor and record path
  wire                        d_rd_valid;
  wire                        d_rd_ready;
  wire [              AW-1:0] d_rd_addr;
  wire                        d_rdata_valid;
  wire [          WORD_W-1:0] d_rdata;
  wire                        d_rd_done;
  wire                        d_rd_err;
  wire                        d_wr_valid;
  wire                        d_wr_ready;
  wire [              AW-1:0] d_wr_addr;
  wire [          WORD_W-1:0] d_wr_data;
  wire                        d_wr_done;
  wire                        d_wr_err;

  // DMA errors
  wire                        dma_err_clear;
  wire                        dma_err_valid;
  wire [              AW-1:0] dma_err_addr;
  wire [                 1:0] dma_err_resp;
  wire                        dma_err_write;
  wire                        dma_idle;

  // command and completion
  wire                        cmd_valid;
  wire                        cmd_ready;
  wire [            OP_W-1:0] cmd_opcode;
  wire [          PSET_W-1:0] cmd_set;
  wire [              AW-1:0] cmd_addr_a;
  wire [              AW-1:0] cmd_addr_b;
  wire [              AW-1:0] cmd_addr_key;
  wire [              AW-1:0] cmd_addr_out;
  wire [        GALOIS_W-1:0] cmd_galois;
  wire                        cpl_valid;
  wire                        cpl_ready;
  wire [        STATUS_W-1:0] cpl_status;

  // parameter set and tables
  wire [          PSET_W-1:0] set_sel;
  wire [                31:0] set_cfg;
  wire [                31:0] set_t;
  wire [                31:0] set_bases;
  wire [                31:0] set_consts;
  wire [              AW-1:0] ws_base;
  wire [         ENTRY_W-1:0] tbla_entry;
  wire [                31:0] tbla_p;
  wire [                31:0] tbla_mu;
  wire [                31:0] tbla_psi;
  wire [                31:0] tbla_psi_inv;
  wire [                31:0] tbla_n_inv;
  wire [                31:0] tbla_p_inv;
  wire [                31:0] tbla_half_p;
  wire [         ENTRY_W-1:0] tblb_entry;
  wire [                31:0] tblb_p;
  wire [                31:0] tblb_mu;
  wire [                31:0] tblb_half_p;
  wire                        crd_valid;
  wire [        CONST_AW-1:0] crd_addr;
  wire [                31:0] crd_data;

  // transfers: port 0 from sm_seq, port 1 from sm_bconv
  wire                        seq_x_valid;
  wire                        seq_x_ready;
  wire                        seq_x_write;
  wire [              AW-1:0] seq_x_addr;
  wire [          XLEN_W-1:0] seq_x_words;
  wire [          SLOT_W-1:0] seq_x_slot;
  wire [          WIDX_W-1:0] seq_x_word;
  wire [          XTAG_W-1:0] seq_x_tag;
  wire                        col_x_valid;
  wire                        col_x_ready;
  wire                        col_x_write;
  wire [              AW-1:0] col_x_addr;
  wire [          XLEN_W-1:0] col_x_words;
  wire [          SLOT_W-1:0] col_x_slot;
  wire [          WIDX_W-1:0] col_x_word;
  wire [          XTAG_W-1:0] col_x_tag;
  wire [          XPORTS-1:0] x_rd_done;
  wire [   XPORTS*XTAG_W-1:0] x_rd_done_tag;
  wire [          XPORTS-1:0] x_wr_done;
  wire [   XPORTS*XTAG_W-1:0] x_wr_done_tag;

  // passes
  wire                        ntt_valid;
  wire                        ntt_ready;
  wire [          SLOT_W-1:0] ntt_slot;
  wire                        ntt_inverse;
  wire [         LOGN_FW-1:0] ntt_logn;
  wire [                31:0] ntt_p;
  wire [                31:0] ntt_mu;
  wire [                31:0] ntt_root;
  wire [                31:0] ntt_n_inv;
  wire                        ntt_done;
  wire                        ntt_idle;
  wire                        mac_valid;
  wire                        mac_ready;
  wire [        MAC_OP_W-1:0] mac_op;
  wire [MAC_SLOTS*SLOT_W-1:0] mac_slots;
  wire [                 1:0] mac_ndig;
  wire                        mac_acc_in;
  wire                        mac_skip_c;
  wire [         LOGN_FW-1:0] mac_logn;
  wire [                31:0] mac_p;
  wire [                31:0] mac_mu;
  wire [                31:0] mac_half_p;
  wire [                31:0] mac_p_inv;
  wire                        mac_done;
  wire                        mac_idle;
  wire                        col_valid;
  wire                        col_ready;
  wire [      COL_KIND_W-1:0] col_kind;
  wire [         DIGIT_W-1:0] col_digit;
  wire [        CONST_AW-1:0] col_dir;
  wire [         LOGN_FW-1:0] col_logn;
  wire [              AW-1:0] col_in_base;
  wire [              AW-1:0] col_out_base;
  wire                        col_done;
  wire                        col_idle;
  wire                        auto_valid;
  wire                        auto_ready;
  wire [          SLOT_W-1:0] auto_src_slot;
  wire [          SLOT_W-1:0] auto_dst_slot;
  wire [         LOGN_FW-1:0] auto_logn;
  wire [                31:0] auto_p;
  wire [          LOGN_MAX:0] auto_h;
  wire                        auto_done;
  wire                        auto_idle;
  wire                        unit_abort;

  // scratchpad clients
  wire [         CLIENTS-1:0] sp_req_valid;
  wire [         CLIENTS-1:0] sp_req_ready;
  wire [         CLIENTS-1:0] sp_req_write;
  wire [  CLIENTS*SLOT_W-1:0] sp_req_slot;
  wire [  CLIENTS*WIDX_W-1:0] sp_req_word;
  wire [  CLIENTS*WORD_W-1:0] sp_req_wdata;
  // ports 0 and 7 only write, so their read returns stay open
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         CLIENTS-1:0] sp_rd_valid;
  wire [  CLIENTS*WORD_W-1:0] sp_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // scratchpad NTT port
  wire                        ntt_own;
  wire [          SLOT_W-1:0] ntt_own_slot;
  wire [       NTT_LANES-1:0] ntt_rd_en;
  wire [       NTT_LANES-1:0] ntt_rd_alt;
  wire [NTT_LANES*WIDX_W-1:0] ntt_rd_word;
  wire [NTT_LANES*WORD_W-1:0] ntt_rd_data;
  wire [       NTT_LANES-1:0] ntt_wr_en;
  wire [       NTT_LANES-1:0] ntt_wr_alt;
  wire [NTT_LANES*WIDX_W-1:0] ntt_wr_word;
  wire [NTT_LANES*WORD_W-1:0] ntt_wr_data;

  // DMA and column ports of the scratchpad
  wire                        spin_req_valid;
  wire [          SLOT_W-1:0] spin_req_slot;
  wire [          WIDX_W-1:0] spin_req_word;
  wire [          WORD_W-1:0] spin_req_wdata;
  wire                        spout_req_valid;
  wire [          SLOT_W-1:0] spout_req_slot;
  wire [          WIDX_W-1:0] spout_req_word;
  wire                        tin_req_valid;
  wire [          SLOT_W-1:0] tin_req_slot;
  wire [          WIDX_W-1:0] tin_req_word;
  wire                        tout_req_valid;
  wire [          SLOT_W-1:0] tout_req_slot;
  wire [          WIDX_W-1:0] tout_req_word;
  wire [          WORD_W-1:0] tout_req_wdata;
  wire [                 3:0] mac_sp_req_valid;
  wire [                 3:0] mac_sp_req_write;
  wire [        4*SLOT_W-1:0] mac_sp_req_slot;
  wire [        4*WIDX_W-1:0] mac_sp_req_word;
  wire [        4*WORD_W-1:0] mac_sp_req_wdata;
  wire                        auto_sp_req_valid;
  wire                        auto_sp_req_write;
  wire [          SLOT_W-1:0] auto_sp_req_slot;
  wire [          WIDX_W-1:0] auto_sp_req_word;
  wire [          WORD_W-1:0] auto_sp_req_wdata;

  // client port order: DMA in, DMA out, MAC 0..3, column in, column out, AUTO
  assign sp_req_valid = {
    auto_sp_req_valid,
    tout_req_valid,
    tin_req_valid,
    mac_sp_req_valid,
    spout_req_valid,
    spin_req_valid
  };
  assign sp_req_write = {auto_sp_req_write, 1'b1, 1'b0, mac_sp_req_write, 1'b0, 1'b1};
  assign sp_req_slot = {
    auto_sp_req_slot, tout_req_slot, tin_req_slot, mac_sp_req_slot, spout_req_slot, spin_req_slot
  };
  assign sp_req_word = {
    auto_sp_req_word, tout_req_word, tin_req_word, mac_sp_req_word, spout_req_word, spin_req_word
  };
  assign sp_req_wdata = {
    auto_sp_req_wdata,
    tout_req_wdata,
    {WORD_W{1'b0}},
    mac_sp_req_wdata,
    {WORD_W{1'b0}},
    spin_req_wdata
  };

  sm_cmd #(
      .BUTTERFLIES(BUTTERFLIES),
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .AXI_DATA_W (AXI_DATA_W),
      .AXI_ADDR_W (AXI_ADDR_W),
      .ID_VALUE   (ID_ROT_ENGINE)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .d_rd_valid    (d_rd_valid),
      .d_rd_ready    (d_rd_ready),
      .d_rd_addr     (d_rd_addr),
      .d_rdata_valid (d_rdata_valid),
      .d_rdata       (d_rdata),
      .d_rd_done     (d_rd_done),
      .d_rd_err      (d_rd_err),
      .d_wr_valid    (d_wr_valid),
      .d_wr_ready    (d_wr_ready),
      .d_wr_addr     (d_wr_addr),
      .d_wr_data     (d_wr_data),
      .d_wr_done     (d_wr_done),
      .d_wr_err      (d_wr_err),
      .dma_err_clear (dma_err_clear),
      .dma_err_valid (dma_err_valid),
      .dma_err_addr  (dma_err_addr),
      .dma_err_resp  (dma_err_resp),
      .dma_err_write (dma_err_write),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd_opcode    (cmd_opcode),
      .cmd_set       (cmd_set),
      .cmd_addr_a    (cmd_addr_a),
      .cmd_addr_b    (cmd_addr_b),
      .cmd_addr_key  (cmd_addr_key),
      .cmd_addr_out  (cmd_addr_out),
      .cmd_galois    (cmd_galois),
      .cpl_valid     (cpl_valid),
      .cpl_ready     (cpl_ready),
      .cpl_status    (cpl_status),
      .set_sel       (set_sel),
      .set_cfg       (set_cfg),
      .set_t         (set_t),
      .set_bases     (set_bases),
      .set_consts    (set_consts),
      .ws_base       (ws_base),
      .tbla_entry    (tbla_entry),
      .tbla_p        (tbla_p),
      .tbla_mu       (tbla_mu),
      .tbla_psi      (tbla_psi),
      .tbla_psi_inv  (tbla_psi_inv),
      .tbla_n_inv    (tbla_n_inv),
      .tbla_p_inv    (tbla_p_inv),
      .tbla_half_p   (tbla_half_p),
      .tblb_entry    (tblb_entry),
      .tblb_p        (tblb_p),
      .tblb_mu       (tblb_mu),
      .tblb_half_p   (tblb_half_p),
      .crd_valid     (crd_valid),
      .crd_addr      (crd_addr),
      .crd_data      (crd_data)
  );

  sm_dma #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_DATA_W (AXI_DATA_W),
      .AXI_ADDR_W (AXI_ADDR_W),
      .AXI_ID_W   (AXI_ID_W)
  ) u_dma (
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
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .x_valid        ({col_x_valid, seq_x_valid}),
      .x_ready        ({col_x_ready, seq_x_ready}),
      .x_write        ({col_x_write, seq_x_write}),
      .x_addr         ({col_x_addr, seq_x_addr}),
      .x_words        ({col_x_words, seq_x_words}),
      .x_slot         ({col_x_slot, seq_x_slot}),
      .x_word         ({col_x_word, seq_x_word}),
      .x_tag          ({col_x_tag, seq_x_tag}),
      .x_rd_done      (x_rd_done),
      .x_rd_done_tag  (x_rd_done_tag),
      .x_wr_done      (x_wr_done),
      .x_wr_done_tag  (x_wr_done_tag),
      .d_rd_valid     (d_rd_valid),
      .d_rd_ready     (d_rd_ready),
      .d_rd_addr      (d_rd_addr),
      .d_rdata_valid  (d_rdata_valid),
      .d_rdata        (d_rdata),
      .d_rd_done      (d_rd_done),
      .d_rd_err       (d_rd_err),
      .d_wr_valid     (d_wr_valid),
      .d_wr_ready     (d_wr_ready),
      .d_wr_addr      (d_wr_addr),
      .d_wr_data      (d_wr_data),
      .d_wr_done      (d_wr_done),
      .d_wr_err       (d_wr_err),
      .err_clear      (dma_err_clear),
      .err_valid      (dma_err_valid),
      .err_addr       (dma_err_addr),
      .err_resp       (dma_err_resp),
      .err_write      (dma_err_write),
      .abort          (unit_abort),
      .idle           (dma_idle),
      .spin_req_valid (spin_req_valid),
      .spin_req_ready (sp_req_ready[PORT_DMA_IN]),
      .spin_req_slot  (spin_req_slot),
      .spin_req_word  (spin_req_word),
      .spin_req_wdata (spin_req_wdata),
      .spout_req_valid(spout_req_valid),
      .spout_req_ready(sp_req_ready[PORT_DMA_OUT]),
      .spout_req_slot (spout_req_slot),
      .spout_req_word (spout_req_word),
      .spout_rd_valid (sp_rd_valid[PORT_DMA_OUT]),
      .spout_rd_data  (sp_rd_data[PORT_DMA_OUT*WORD_W+:WORD_W])
  );

  sm_spad #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .CLIENTS    (CLIENTS),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_spad (
      .clk        (clk),
      .rst_n      (rst_n),
      .c_req_valid(sp_req_valid),
      .c_req_ready(sp_req_ready),
      .c_req_write(sp_req_write),
      .c_req_slot (sp_req_slot),
      .c_req_word (sp_req_word),
      .c_req_wdata(sp_req_wdata),
      .c_rd_valid (sp_rd_valid),
      .c_rd_data  (sp_rd_data),
      .ntt_own    (ntt_own),
      .ntt_slot   (ntt_own_slot),
      .ntt_rd_en  (ntt_rd_en),
      .ntt_rd_alt (ntt_rd_alt),
      .ntt_rd_word(ntt_rd_word),
      .ntt_rd_data(ntt_rd_data),
      .ntt_wr_en  (ntt_wr_en),
      .ntt_wr_alt (ntt_wr_alt),
      .ntt_wr_word(ntt_wr_word),
      .ntt_wr_data(ntt_wr_data)
  );

  sm_ntt #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_ntt (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_valid  (ntt_valid),
      .pass_ready  (ntt_ready),
      .pass_slot   (ntt_slot),
      .pass_inverse(ntt_inverse),
      .pass_logn   (ntt_logn),
      .pass_p      (ntt_p),
      .pass_mu     (ntt_mu),
      .pass_root   (ntt_root),
      .pass_n_inv  (ntt_n_inv),
      .pass_done   (ntt_done),
      .abort       (unit_abort),
      .idle        (ntt_idle),
      .spad_own    (ntt_own),
      .spad_slot   (ntt_own_slot),
      .spad_rd_en  (ntt_rd_en),
      .spad_rd_alt (ntt_rd_alt),
      .spad_rd_word(ntt_rd_word),
      .spad_rd_data(ntt_rd_data),
      .spad_wr_en  (ntt_wr_en),
      .spad_wr_alt (ntt_wr_alt),
      .spad_wr_word(ntt_wr_word),
      .spad_wr_data(ntt_wr_data)
  );

  sm_mac #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .ROTATION   (1),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_valid  (mac_valid),
      .pass_ready  (mac_ready),
      .pass_op     (mac_op),
      .pass_slots  (mac_slots),
      .pass_ndig   (mac_ndig),
      .pass_acc_in (mac_acc_in),
      .pass_logn   (mac_logn),
      .pass_p      (mac_p),
      .pass_mu     (mac_mu),
      .pass_half_p (mac_half_p),
      .pass_p_inv  (mac_p_inv),
      .pass_skip_c (mac_skip_c),
      .pass_done   (mac_done),
      .abort       (unit_abort),
      .idle        (mac_idle),
      .sp_req_valid(mac_sp_req_valid),
      .sp_req_ready(sp_req_ready[PORT_MAC3:PORT_MAC0]),
      .sp_req_write(mac_sp_req_write),
      .sp_req_slot (mac_sp_req_slot),
      .sp_req_word (mac_sp_req_word),
      .sp_req_wdata(mac_sp_req_wdata),
      .sp_rd_valid (sp_rd_valid[PORT_MAC3:PORT_MAC0]),
      .sp_rd_data  (sp_rd_data[PORT_MAC0*WORD_W+:4*WORD_W])
  );

  sm_bconv #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .ROTATION   (1)
  ) u_bconv (
      .clk           (clk),
      .rst_n         (rst_n),
      .pass_valid    (col_valid),
      .pass_ready    (col_ready),
      .pass_kind     (col_kind),
      .pass_digit    (col_digit),
      .pass_dir      (col_dir),
      .pass_logn     (col_logn),
      .pass_in_base  (col_in_base),
      .pass_out_base (col_out_base),
      .pass_done     (col_done),
      .abort         (unit_abort),
      .idle          (col_idle),
      .crd_valid     (crd_valid),
      .crd_addr      (crd_addr),
      .crd_data      (crd_data),
      .tbl_entry     (tblb_entry),
      .tbl_p         (tblb_p),
      .tbl_mu        (tblb_mu),
      .tbl_half_p    (tblb_half_p),
      .x_valid       (col_x_valid),
      .x_ready       (col_x_ready),
      .x_write       (col_x_write),
      .x_addr        (col_x_addr),
      .x_words       (col_x_words),
      .x_slot        (col_x_slot),
      .x_word        (col_x_word),
      .x_tag         (col_x_tag),
      .x_rd_done     (x_rd_done[XPORT_COL]),
      .x_rd_done_tag (x_rd_done_tag[XPORT_COL*XTAG_W+:XTAG_W]),
      .x_wr_done     (x_wr_done[XPORT_COL]),
      .x_wr_done_tag (x_wr_done_tag[XPORT_COL*XTAG_W+:XTAG_W]),
      .tin_req_valid (tin_req_valid),
      .tin_req_ready (sp_req_ready[PORT_COL_IN]),
      .tin_req_slot  (tin_req_slot),
      .tin_req_word  (tin_req_word),
      .tin_rd_valid  (sp_rd_valid[PORT_COL_IN]),
      .tin_rd_data   (sp_rd_data[PORT_COL_IN*WORD_W+:WORD_W]),
      .tout_req_valid(tout_req_valid),
      .tout_req_ready(sp_req_ready[PORT_COL_OUT]),
      .tout_req_slot (tout_req_slot),
      .tout_req_word (tout_req_word),
      .tout_req_wdata(tout_req_wdata)
  );

  sm_seq #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .ROTATION   (1)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd_opcode   (cmd_opcode),
      .cmd_set      (cmd_set),
      .cmd_addr_a   (cmd_addr_a),
      .cmd_addr_b   (cmd_addr_b),
      .cmd_addr_key (cmd_addr_key),
      .cmd_addr_out (cmd_addr_out),
      .cmd_galois   (cmd_galois),
      .cpl_valid    (cpl_valid),
      .cpl_ready    (cpl_ready),
      .cpl_status   (cpl_status),
      .set_sel      (set_sel),
      .set_cfg      (set_cfg),
      .set_t        (set_t),
      .set_bases    (set_bases),
      .set_consts   (set_consts),
      .ws_base      (ws_base),
      .tbl_entry    (tbla_entry),
      .tbl_p        (tbla_p),
      .tbl_mu       (tbla_mu),
      .tbl_psi      (tbla_psi),
      .tbl_psi_inv  (tbla_psi_inv),
      .tbl_n_inv    (tbla_n_inv),
      .tbl_p_inv    (tbla_p_inv),
      .tbl_half_p   (tbla_half_p),
      .x_valid      (seq_x_valid),
      .x_ready      (seq_x_ready),
      .x_write      (seq_x_write),
      .x_addr       (seq_x_addr),
      .x_words      (seq_x_words),
      .x_slot       (seq_x_slot),
      .x_word       (seq_x_word),
      .x_tag        (seq_x_tag),
      .x_rd_done    (x_rd_done[XPORT_SEQ]),
      .x_rd_done_tag(x_rd_done_tag[XPORT_SEQ*XTAG_W+:XTAG_W]),
      .x_wr_done    (x_wr_done[XPORT_SEQ]),
      .x_wr_done_tag(x_wr_done_tag[XPORT_SEQ*XTAG_W+:XTAG_W]),
      .ntt_valid    (ntt_valid),
      .ntt_ready    (ntt_ready),
      .ntt_slot     (ntt_slot),
      .ntt_inverse  (ntt_inverse),
      .ntt_logn     (ntt_logn),
      .ntt_p        (ntt_p),
      .ntt_mu       (ntt_mu),
      .ntt_root     (ntt_root),
      .ntt_n_inv    (ntt_n_inv),
      .ntt_done     (ntt_done),
      .mac_valid    (mac_valid),
      .mac_ready    (mac_ready),
      .mac_op       (mac_op),
      .mac_slots    (mac_slots),
      .mac_ndig     (mac_ndig),
      .mac_acc_in   (mac_acc_in),
      .mac_logn     (mac_logn),
      .mac_p        (mac_p),
      .mac_mu       (mac_mu),
      .mac_half_p   (mac_half_p),
      .mac_p_inv    (mac_p_inv),
      .mac_skip_c   (mac_skip_c),
      .mac_done     (mac_done),
      .col_valid    (col_valid),
      .col_ready    (col_ready),
      .col_kind     (col_kind),
      .col_digit    (col_digit),
      .col_dir      (col_dir),
      .col_logn     (col_logn),
      .col_in_base  (col_in_base),
      .col_out_base (col_out_base),
      .col_done     (col_done),
      .auto_valid   (auto_valid),
      .auto_ready   (auto_ready),
      .auto_src_slot(auto_src_slot),
      .auto_dst_slot(auto_dst_slot),
      .auto_logn    (auto_logn),
      .auto_p       (auto_p),
      .auto_h       (auto_h),
      .auto_done    (auto_done),
      .auto_idle    (auto_idle),
      .dma_err_valid(dma_err_valid),
      .unit_abort   (unit_abort),
      .dma_idle     (dma_idle),
      .ntt_idle     (ntt_idle),
      .mac_idle     (mac_idle),
      .col_idle     (col_idle)
  );

  sm_auto #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_auto (
      .clk          (clk),
      .rst_n        (rst_n),
      .pass_valid   (auto_valid),
      .pass_ready   (auto_ready),
      .pass_src_slot(auto_src_slot),
      .pass_dst_slot(auto_dst_slot),
      .pass_logn    (auto_logn),
      .pass_p       (auto_p),
      .pass_h       (auto_h),
      .pass_done    (auto_done),
      .abort        (unit_abort),
      .idle         (auto_idle),
      .sp_req_valid (auto_sp_req_valid),
      .sp_req_ready (sp_req_ready[PORT_AUTO]),
      .sp_req_write (auto_sp_req_write),
      .sp_req_slot  (auto_sp_req_slot),
      .sp_req_word  (auto_sp_req_word),
      .sp_req_wdata (auto_sp_req_wdata),
      .sp_rd_valid  (sp_rd_valid[PORT_AUTO]),
      .sp_rd_data   (sp_rd_data[PORT_AUTO*WORD_W+:WORD_W])
  );

endmodule
