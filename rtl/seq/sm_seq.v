module sm_seq #(
  parameter LOGN_MAX = 14,
  parameter L_MAX = 8,
  parameter BUTTERFLIES = 16,
  parameter AXI_ADDR_W = 40
) (
  input                                   clk,
  input                                   rst_n,

  // command from sm_cmd
  input                                   cmd_valid,
  output                                  cmd_ready,
  input      [7:0]                        cmd_opcode,
  input      [2:0]                        cmd_set,
  input      [AXI_ADDR_W-1:0]             cmd_addr_a,
  input      [AXI_ADDR_W-1:0]             cmd_addr_b,
  input      [AXI_ADDR_W-1:0]             cmd_addr_key,
  input      [AXI_ADDR_W-1:0]             cmd_addr_out,
  output                                  cpl_valid,
  input                                   cpl_ready,
  output     [1:0]                        cpl_status,

  // parameter sets and prime table port A in sm_cmd
  output     [2:0]                        set_sel,
  input      [31:0]                       set_cfg,
  input      [31:0]                       set_t,
  input      [31:0]                       set_bases,
  input      [31:0]                       set_consts,
  input      [AXI_ADDR_W-1:0]             ws_base,
  output     [4:0]                        tbl_entry,
  input      [31:0]                       tbl_p,
  input      [31:0]                       tbl_mu,
  input      [31:0]                       tbl_psi,
  input      [31:0]                       tbl_psi_inv,
  input      [31:0]                       tbl_n_inv,
  input      [31:0]                       tbl_p_inv,
  input      [31:0]                       tbl_half_p,

  // limb transfers on sm_dma port 0
  output                                  x_valid,
  input                                   x_ready,
  output                                  x_write,
  output     [AXI_ADDR_W-1:0]             x_addr,
  output     [LOGN_MAX-3:0]               x_words,
  output     [3:0]                        x_slot,
  output     [LOGN_MAX-4:0]               x_word,
  output     [7:0]                        x_tag,
  input                                   x_rd_done,
  input      [7:0]                        x_rd_done_tag,
  input                                   x_wr_done,
  input      [7:0]                        x_wr_done_tag,

  // NTT pass queue
  output                                  ntt_valid,
  input                                   ntt_ready,
  output     [3:0]                        ntt_slot,
  output                                  ntt_inverse,
  output     [4:0]                        ntt_logn,
  output     [31:0]                       ntt_p,
  output     [31:0]                       ntt_mu,
  output     [31:0]                       ntt_root,
  output     [31:0]                       ntt_n_inv,
  input                                   ntt_done,

  // MAC pass queue
  output                                  mac_valid,
  input                                   mac_ready,
  output     [1:0]                        mac_op,
  output     [8*4-1:0]                    mac_slots,
  output     [1:0]                        mac_ndig,
  output                                  mac_acc_in,
  output     [4:0]                        mac_logn,
  output     [31:0]                       mac_p,
  output     [31:0]                       mac_mu,
  output     [31:0]                       mac_half_p,
  output     [31:0]                       mac_p_inv,
  input                                   mac_done,

  // column pass queue
  output                                  col_valid,
  input                                   col_ready,
  output     [2:0]                        col_kind,
  output     [2:0]                        col_digit,
  output     [12:0]                       col_dir,
  output     [4:0]                        col_logn,
  output     [AXI_ADDR_W-1:0]             col_in_base,
  output     [AXI_ADDR_W-1:0]             col_out_base,
  input                                   col_done,

  // errors and abort
  input                                   dma_err_valid,
  output                                  unit_abort,
  input                                   dma_idle,
  input                                   ntt_idle,
  input                                   mac_idle,
  input                                   col_idle
);

endmodule
