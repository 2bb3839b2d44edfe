module sm_spad #(
  parameter LOGN_MAX = 14,
  parameter L_MAX = 8,
  parameter BUTTERFLIES = 16,
  parameter AXI_ADDR_W = 40
) (
  input                                   clk,
  input                                   rst_n,

  // word clients, one request per port and cycle
  input      [7:0]                        c_req_valid,
  output     [7:0]                        c_req_ready,
  input      [7:0]                        c_req_write,
  input      [8*4-1:0]                    c_req_slot,
  input      [8*(LOGN_MAX-3)-1:0]         c_req_word,
  input      [8*256-1:0]                  c_req_wdata,
  output     [7:0]                        c_rd_valid,
  output     [8*256-1:0]                  c_rd_data,

  // NTT: owns the group of ntt_slot and group 7 while ntt_own is high
  input                                   ntt_own,
  input      [3:0]                        ntt_slot,
  input      [BUTTERFLIES/4-1:0]          ntt_rd_en,
  input      [BUTTERFLIES/4-1:0]          ntt_rd_alt,
  input      [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] ntt_rd_word,
  output     [BUTTERFLIES/4*256-1:0]      ntt_rd_data,
  input      [BUTTERFLIES/4-1:0]          ntt_wr_en,
  input      [BUTTERFLIES/4-1:0]          ntt_wr_alt,
  input      [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] ntt_wr_word,
  input      [BUTTERFLIES/4*256-1:0]      ntt_wr_data
);

endmodule
