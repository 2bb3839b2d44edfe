module sm_mac #(
  parameter LOGN_MAX = 14,
  parameter L_MAX = 8,
  parameter BUTTERFLIES = 16,
  parameter AXI_ADDR_W = 40
) (
  input                                   clk,
  input                                   rst_n,

  // pass queue head from sm_seq
  input                                   pass_valid,
  output                                  pass_ready,
  input      [1:0]                        pass_op,
  input      [8*4-1:0]                    pass_slots,
  input      [1:0]                        pass_ndig,
  input                                   pass_acc_in,
  input      [4:0]                        pass_logn,
  input      [31:0]                       pass_p,
  input      [31:0]                       pass_mu,
  input      [31:0]                       pass_half_p,
  input      [31:0]                       pass_p_inv,
  output                                  pass_done,
  input                                   abort,
  output                                  idle,

  // scratchpad client ports 2 to 5
  output     [3:0]                        sp_req_valid,
  input      [3:0]                        sp_req_ready,
  output     [3:0]                        sp_req_write,
  output     [4*4-1:0]                    sp_req_slot,
  output     [4*(LOGN_MAX-3)-1:0]         sp_req_word,
  output     [4*256-1:0]                  sp_req_wdata,
  input      [3:0]                        sp_rd_valid,
  input      [4*256-1:0]                  sp_rd_data
);

endmodule
