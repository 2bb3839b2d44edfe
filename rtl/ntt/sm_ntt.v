module sm_ntt #(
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
  input      [3:0]                        pass_slot,
  input                                   pass_inverse,
  input      [4:0]                        pass_logn,
  input      [31:0]                       pass_p,
  input      [31:0]                       pass_mu,
  input      [31:0]                       pass_root,
  input      [31:0]                       pass_n_inv,
  output                                  pass_done,
  input                                   abort,
  output                                  idle,

  // scratchpad ownership port
  output                                  spad_own,
  output     [3:0]                        spad_slot,
  output     [BUTTERFLIES/4-1:0]          spad_rd_en,
  output     [BUTTERFLIES/4-1:0]          spad_rd_alt,
  output     [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] spad_rd_word,
  input      [BUTTERFLIES/4*256-1:0]      spad_rd_data,
  output     [BUTTERFLIES/4-1:0]          spad_wr_en,
  output     [BUTTERFLIES/4-1:0]          spad_wr_alt,
  output     [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] spad_wr_word,
  output     [BUTTERFLIES/4*256-1:0]      spad_wr_data
);

endmodule
