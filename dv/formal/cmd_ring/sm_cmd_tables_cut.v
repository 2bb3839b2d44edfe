// Port list of sm_cmd_tables with no body, so that the ring proof cuts the
// tables out and sees their outputs as free inputs.
module sm_cmd_tables #(
  parameter BUTTERFLIES = 16,
  parameter LOGN_MAX = 14,
  parameter L_MAX = 8,
  parameter AXI_ADDR_W = 40
) (
  input clk,
  input rst_n,

  // host register access, word index within the region
  input         host_set_we,
  input         host_prime_we,
  input  [ 7:0] host_wr_index,
  input  [31:0] host_wdata,
  input  [ 7:0] host_rd_index,
  output [31:0] host_set_rdata,
  output [31:0] host_prime_rdata,

  // host constant RAM access
  input         host_ram_req,
  input         host_ram_we,
  input  [12:0] host_ram_addr,
  input  [31:0] host_ram_wdata,
  output        host_ram_grant,
  output [31:0] host_ram_rdata,

  // parameter set view
  input  [ 2:0] set_sel,
  output [31:0] set_cfg,
  output [31:0] set_t,
  output [31:0] set_bases,
  output [31:0] set_consts,

  // prime table port A
  input  [ 4:0] tbla_entry,
  output [31:0] tbla_p,
  output [31:0] tbla_mu,
  output [31:0] tbla_psi,
  output [31:0] tbla_psi_inv,
  output [31:0] tbla_n_inv,
  output [31:0] tbla_p_inv,
  output [31:0] tbla_half_p,

  // prime table port B
  input  [ 4:0] tblb_entry,
  output [31:0] tblb_p,
  output [31:0] tblb_mu,
  output [31:0] tblb_half_p,

  // constant RAM read port
  input         crd_valid,
  input  [12:0] crd_addr,
  output [31:0] crd_data
);
endmodule
