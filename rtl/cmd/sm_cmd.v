module sm_cmd #(
  parameter BUTTERFLIES = 16,
  parameter LOGN_MAX = 14,
  parameter L_MAX = 8,
  parameter AXI_DATA_W = 256,
  parameter AXI_ADDR_W = 40
) (
  input                       clk,
  input                       rst_n,

  // register slave
  input      [15:0]           s_axil_awaddr,
  input                       s_axil_awvalid,
  output                      s_axil_awready,
  input      [31:0]           s_axil_wdata,
  input      [3:0]            s_axil_wstrb,
  input                       s_axil_wvalid,
  output                      s_axil_wready,
  output     [1:0]            s_axil_bresp,
  output                      s_axil_bvalid,
  input                       s_axil_bready,
  input      [15:0]           s_axil_araddr,
  input                       s_axil_arvalid,
  output                      s_axil_arready,
  output     [31:0]           s_axil_rdata,
  output     [1:0]            s_axil_rresp,
  output                      s_axil_rvalid,
  input                       s_axil_rready,
  output                      irq,

  // descriptor fetch and record write through sm_dma
  output                      d_rd_valid,
  input                       d_rd_ready,
  output     [AXI_ADDR_W-1:0] d_rd_addr,
  input                       d_rdata_valid,
  input      [255:0]          d_rdata,
  input                       d_rd_done,
  input                       d_rd_err,
  output                      d_wr_valid,
  input                       d_wr_ready,
  output     [AXI_ADDR_W-1:0] d_wr_addr,
  output     [255:0]          d_wr_data,
  input                       d_wr_done,
  input                       d_wr_err,
  output                      dma_err_clear,
  input                       dma_err_valid,
  input      [AXI_ADDR_W-1:0] dma_err_addr,
  input      [1:0]            dma_err_resp,
  input                       dma_err_write,

  // command to sm_seq
  output                      cmd_valid,
  input                       cmd_ready,
  output     [7:0]            cmd_opcode,
  output     [2:0]            cmd_set,
  output     [AXI_ADDR_W-1:0] cmd_addr_a,
  output     [AXI_ADDR_W-1:0] cmd_addr_b,
  output     [AXI_ADDR_W-1:0] cmd_addr_key,
  output     [AXI_ADDR_W-1:0] cmd_addr_out,
  input                       cpl_valid,
  output                      cpl_ready,
  input      [1:0]            cpl_status,

  // parameter sets and workspace base
  input      [2:0]            set_sel,
  output     [31:0]           set_cfg,
  output     [31:0]           set_t,
  output     [31:0]           set_bases,
  output     [31:0]           set_consts,
  output     [AXI_ADDR_W-1:0] ws_base,

  // prime table port A (sm_seq), data one cycle after the entry
  input      [4:0]            tbla_entry,
  output     [31:0]           tbla_p,
  output     [31:0]           tbla_mu,
  output     [31:0]           tbla_psi,
  output     [31:0]           tbla_psi_inv,
  output     [31:0]           tbla_n_inv,
  output     [31:0]           tbla_p_inv,
  output     [31:0]           tbla_half_p,

  // prime table port B (sm_bconv), data one cycle after the entry
  input      [4:0]            tblb_entry,
  output     [31:0]           tblb_p,
  output     [31:0]           tblb_mu,
  output     [31:0]           tblb_half_p,

  // constant RAM read port (sm_bconv), data two cycles after the request
  input                       crd_valid,
  input      [12:0]           crd_addr,
  output     [31:0]           crd_data
);

endmodule
