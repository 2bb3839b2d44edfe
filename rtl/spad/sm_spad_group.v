// One group of four scratchpad banks with their arbiters and read selection.
// The parent decodes which clients and NTT lanes address the group, so all
// eight groups are the same module and can be laid out once. Accesses are
// registered at the bank inputs, and read data leaves without a register,
// picked from the four banks by the bank of the access two cycles earlier.
module sm_spad_group #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter CLIENTS = 8,
    // common unit parameter, no address lives here
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input clk,
    input rst_n,

    // clients that address this group
    input  [             CLIENTS-1:0] c_req,
    input  [           CLIENTS*2-1:0] c_bank,
    input  [             CLIENTS-1:0] c_write,
    input  [CLIENTS*(LOGN_MAX-4)-1:0] c_row,
    input  [         CLIENTS*256-1:0] c_wdata,
    output [           4*CLIENTS-1:0] c_grant,
    input  [           CLIENTS*2-1:0] c_rd_sel,
    output [         CLIENTS*256-1:0] c_rd_data,

    // NTT lanes that hit this group
    input  [             BUTTERFLIES/4-1:0] lane_rd_hit,
    input  [           BUTTERFLIES/4*2-1:0] lane_rd_bank,
    input  [BUTTERFLIES/4*(LOGN_MAX-4)-1:0] lane_rd_row,
    input  [             BUTTERFLIES/4-1:0] lane_wr_hit,
    input  [           BUTTERFLIES/4*2-1:0] lane_wr_bank,
    input  [BUTTERFLIES/4*(LOGN_MAX-4)-1:0] lane_wr_row,
    input  [         BUTTERFLIES/4*256-1:0] lane_wr_data,
    input  [           BUTTERFLIES/4*2-1:0] lane_rd_sel,
    output [         BUTTERFLIES/4*256-1:0] lane_rd_data
);

  // The shared definitions carry constants and helpers this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  integer b;
  integer i;
  integer l;

  genvar gb;
  genvar gp;
  genvar gl;

  // requests per bank and round-robin grants
  reg [GROUP_BANKS*CLIENTS-1:0] bank_req;

  always @(*) begin
    for (b = 0; b < GROUP_BANKS; b = b + 1) begin
      for (i = 0; i < CLIENTS; i = i + 1) begin
        bank_req[b*CLIENTS+i] = c_req[i] && c_bank[i*2+:2] == b[1:0];
      end
    end
  end

  generate
    for (gb = 0; gb < GROUP_BANKS; gb = gb + 1) begin : g_arb
      sm_spad_arb #(
          .REQS(CLIENTS)
      ) u_arb (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (bank_req[gb*CLIENTS+:CLIENTS]),
          .grant(c_grant[gb*CLIENTS+:CLIENTS])
      );
    end
  endgenerate

  // bank input selection
  reg               bank_en_next   [0:GROUP_BANKS-1];
  reg               bank_we_next   [0:GROUP_BANKS-1];
  reg [BANK_AW-1:0] bank_row_next  [0:GROUP_BANKS-1];
  reg [ WORD_W-1:0] bank_wdata_next[0:GROUP_BANKS-1];

  always @(*) begin
    for (b = 0; b < GROUP_BANKS; b = b + 1) begin
      bank_en_next[b]    = 1'b0;
      bank_we_next[b]    = 1'b0;
      bank_row_next[b]   = {BANK_AW{1'b0}};
      bank_wdata_next[b] = {WORD_W{1'b0}};

      for (i = 0; i < CLIENTS; i = i + 1) begin
        if (c_grant[b*CLIENTS+i]) begin
          bank_en_next[b]    = 1'b1;
          bank_we_next[b]    = c_write[i];
          bank_row_next[b]   = c_row[i*BANK_AW+:BANK_AW];
          bank_wdata_next[b] = c_wdata[i*WORD_W+:WORD_W];
        end
      end

      for (l = 0; l < NTT_LANES; l = l + 1) begin
        if (lane_rd_hit[l] && lane_rd_bank[l*2+:2] == b[1:0]) begin
          bank_en_next[b]  = 1'b1;
          bank_we_next[b]  = 1'b0;
          bank_row_next[b] = lane_rd_row[l*BANK_AW+:BANK_AW];
        end
        if (lane_wr_hit[l] && lane_wr_bank[l*2+:2] == b[1:0]) begin
          bank_en_next[b]    = 1'b1;
          bank_we_next[b]    = 1'b1;
          bank_row_next[b]   = lane_wr_row[l*BANK_AW+:BANK_AW];
          bank_wdata_next[b] = lane_wr_data[l*WORD_W+:WORD_W];
        end
      end
    end
  end

  // bank input registers
  reg                bank_en_reg   [0:GROUP_BANKS-1];
  reg                bank_we_reg   [0:GROUP_BANKS-1];
  reg  [BANK_AW-1:0] bank_row_reg  [0:GROUP_BANKS-1];
  reg  [ WORD_W-1:0] bank_wdata_reg[0:GROUP_BANKS-1];
  wire [ WORD_W-1:0] bank_rdata    [0:GROUP_BANKS-1];

  always @(posedge clk) begin
    for (b = 0; b < GROUP_BANKS; b = b + 1) begin
      if (!rst_n) begin
        bank_en_reg[b] <= 1'b0;
      end else begin
        bank_en_reg[b] <= bank_en_next[b];
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < GROUP_BANKS; b = b + 1) begin
      if (bank_en_next[b]) begin
        bank_we_reg[b]  <= bank_we_next[b];
        bank_row_reg[b] <= bank_row_next[b];
      end
      if (bank_en_next[b] && bank_we_next[b]) begin
        bank_wdata_reg[b] <= bank_wdata_next[b];
      end
    end
  end

  generate
    for (gb = 0; gb < GROUP_BANKS; gb = gb + 1) begin : g_bank
      sm_ram_sp #(
          .WIDTH (WORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_AW)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en_reg[gb]),
          .we   (bank_we_reg[gb]),
          .addr (bank_row_reg[gb]),
          .wdata(bank_wdata_reg[gb]),
          .rdata(bank_rdata[gb])
      );
    end
  endgenerate

  // read selection
  generate
    for (gp = 0; gp < CLIENTS; gp = gp + 1) begin : g_port_rd
      assign c_rd_data[gp*WORD_W+:WORD_W] = bank_rdata[c_rd_sel[gp*2+:2]];
    end
    for (gl = 0; gl < NTT_LANES; gl = gl + 1) begin : g_lane_rd
      assign lane_rd_data[gl*WORD_W+:WORD_W] = bank_rdata[lane_rd_sel[gl*2+:2]];
    end
  endgenerate

endmodule
