module sm_bconv #(
  parameter LOGN_MAX = 14,
  parameter L_MAX = 8,
  parameter BUTTERFLIES = 16,
  parameter AXI_ADDR_W = 40
) (
  input                                   clk,
  input                                   rst_n,

  // column pass queue head from sm_seq
  input                                   pass_valid,
  output                                  pass_ready,
  input      [2:0]                        pass_kind,
  input      [2:0]                        pass_digit,
  input      [12:0]                       pass_dir,
  input      [4:0]                        pass_logn,
  input      [AXI_ADDR_W-1:0]             pass_in_base,
  input      [AXI_ADDR_W-1:0]             pass_out_base,
  output                                  pass_done,
  input                                   abort,
  output                                  idle,

  // constant RAM and prime table port B in sm_cmd
  output                                  crd_valid,
  output     [12:0]                       crd_addr,
  input      [31:0]                       crd_data,
  output     [4:0]                        tbl_entry,
  input      [31:0]                       tbl_p,
  input      [31:0]                       tbl_mu,
  input      [31:0]                       tbl_half_p,

  // tile transfers on sm_dma port 1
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

  // scratchpad client ports 6 (tile reads) and 7 (tile writes)
  output                                  tin_req_valid,
  input                                   tin_req_ready,
  output     [3:0]                        tin_req_slot,
  output     [LOGN_MAX-4:0]               tin_req_word,
  input                                   tin_rd_valid,
  input      [255:0]                      tin_rd_data,
  output                                  tout_req_valid,
  input                                   tout_req_ready,
  output     [3:0]                        tout_req_slot,
  output     [LOGN_MAX-4:0]               tout_req_word,
  output     [255:0]                      tout_req_wdata
);

endmodule
