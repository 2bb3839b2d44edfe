// Scratchpad of 32 single-port banks shared by the word clients and the NTT.
// The banks sit in eight identical sm_spad_group blocks of four, each with a
// round-robin arbiter per bank, and this level decodes which group every
// client and NTT lane addresses. Data returns three cycles after the grant,
// through the bank input register, the RAM and the output register here.
// While the NTT owns its two groups, no client is granted a bank there.
module sm_spad #(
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

    // word clients, one request per port and cycle
    input  [             CLIENTS-1:0] c_req_valid,
    output [             CLIENTS-1:0] c_req_ready,
    input  [             CLIENTS-1:0] c_req_write,
    input  [           CLIENTS*4-1:0] c_req_slot,
    input  [CLIENTS*(LOGN_MAX-3)-1:0] c_req_word,
    input  [         CLIENTS*256-1:0] c_req_wdata,
    output [             CLIENTS-1:0] c_rd_valid,
    output [         CLIENTS*256-1:0] c_rd_data,

    // NTT: owns the group of ntt_slot and group 7 while ntt_own is high
    input                                   ntt_own,
    input  [                           3:0] ntt_slot,
    input  [             BUTTERFLIES/4-1:0] ntt_rd_en,
    input  [             BUTTERFLIES/4-1:0] ntt_rd_alt,
    input  [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] ntt_rd_word,
    output [         BUTTERFLIES/4*256-1:0] ntt_rd_data,
    input  [             BUTTERFLIES/4-1:0] ntt_wr_en,
    input  [             BUTTERFLIES/4-1:0] ntt_wr_alt,
    input  [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] ntt_wr_word,
    input  [         BUTTERFLIES/4*256-1:0] ntt_wr_data
);

  // The shared definitions carry constants and helpers this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_IDX_W = 5;
  localparam GROUP_IDX_W = 3;
  localparam [GROUP_IDX_W-1:0] OWN_ALT_GROUP = NTT_GROUP;

  integer                         b;
  integer                         g;
  integer                         i;
  integer                         l;

  // client decode
  wire    [           SLOT_W-1:0] port_slot                        [  0:CLIENTS-1];
  wire    [           WIDX_W-1:0] port_word                        [  0:CLIENTS-1];
  wire    [       BANK_IDX_W-1:0] port_bank                        [  0:CLIENTS-1];
  wire    [          BANK_AW-1:0] port_row                         [  0:CLIENTS-1];
  wire    [          CLIENTS-1:0] port_blocked;
  wire    [        CLIENTS*2-1:0] port_local_bank;
  wire    [  CLIENTS*BANK_AW-1:0] port_rows;
  wire    [        CLIENTS*2-1:0] port_sel_bank;

  // NTT lane decode
  wire    [       BANK_IDX_W-1:0] ntt_rd_bank                      [0:NTT_LANES-1];
  wire    [          BANK_AW-1:0] ntt_rd_row                       [0:NTT_LANES-1];
  wire    [       BANK_IDX_W-1:0] ntt_wr_bank                      [0:NTT_LANES-1];
  wire    [          BANK_AW-1:0] ntt_wr_row                       [0:NTT_LANES-1];
  wire    [      NTT_LANES*2-1:0] lane_rd_local_bank;
  wire    [NTT_LANES*BANK_AW-1:0] lane_rd_rows;
  wire    [      NTT_LANES*2-1:0] lane_wr_local_bank;
  wire    [NTT_LANES*BANK_AW-1:0] lane_wr_rows;
  wire    [      NTT_LANES*2-1:0] lane_sel_bank;

  wire    [      GROUP_IDX_W-1:0] own_group = ntt_slot[SLOT_W-1:1];

  genvar gg;
  genvar gp;
  genvar gl;

  generate
    for (gp = 0; gp < CLIENTS; gp = gp + 1) begin : g_port_decode
      assign port_slot[gp] = c_req_slot[gp*SLOT_W+:SLOT_W];
      assign port_word[gp] = c_req_word[gp*WIDX_W+:WIDX_W];
      assign port_bank[gp] = {port_slot[gp][SLOT_W-1:1], spad_bank(port_word[gp])};
      assign port_row[gp] = spad_row(port_slot[gp][0], port_word[gp]);
      assign port_local_bank[gp*2+:2] = port_bank[gp][1:0];
      assign port_rows[gp*BANK_AW+:BANK_AW] = port_row[gp];
      assign port_blocked[gp] = ntt_own &&
                                (port_slot[gp][SLOT_W-1:1] == own_group ||
                                 port_slot[gp][SLOT_W-1:1] == OWN_ALT_GROUP);
    end

    for (gl = 0; gl < NTT_LANES; gl = gl + 1) begin : g_lane_decode
      wire [WIDX_W-1:0] rd_word = ntt_rd_word[gl*WIDX_W+:WIDX_W];
      wire [WIDX_W-1:0] wr_word = ntt_wr_word[gl*WIDX_W+:WIDX_W];
      assign ntt_rd_bank[gl] = {(ntt_rd_alt[gl] ? OWN_ALT_GROUP : own_group), spad_bank(rd_word)};
      assign ntt_rd_row[gl] = spad_row(ntt_slot[0], rd_word);
      assign ntt_wr_bank[gl] = {(ntt_wr_alt[gl] ? OWN_ALT_GROUP : own_group), spad_bank(wr_word)};
      assign ntt_wr_row[gl] = spad_row(ntt_slot[0], wr_word);
      assign lane_rd_local_bank[gl*2+:2] = ntt_rd_bank[gl][1:0];
      assign lane_rd_rows[gl*BANK_AW+:BANK_AW] = ntt_rd_row[gl];
      assign lane_wr_local_bank[gl*2+:2] = ntt_wr_bank[gl][1:0];
      assign lane_wr_rows[gl*BANK_AW+:BANK_AW] = ntt_wr_row[gl];
    end
  endgenerate

  // group requests and lane hits
  reg  [  GROUPS*CLIENTS-1:0] group_req;
  reg  [GROUPS*NTT_LANES-1:0] group_rd_hit;
  reg  [GROUPS*NTT_LANES-1:0] group_wr_hit;
  wire [   BANKS*CLIENTS-1:0] bank_grant;
  reg  [         CLIENTS-1:0] port_ready;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (i = 0; i < CLIENTS; i = i + 1) begin
        group_req[g*CLIENTS+i] = c_req_valid[i] && !port_blocked[i] &&
                                 port_bank[i][BANK_IDX_W-1:2] == g[GROUP_IDX_W-1:0];
      end
      for (l = 0; l < NTT_LANES; l = l + 1) begin
        group_rd_hit[g*NTT_LANES+l] = ntt_rd_en[l] &&
                                      ntt_rd_bank[l][BANK_IDX_W-1:2] == g[GROUP_IDX_W-1:0];
        group_wr_hit[g*NTT_LANES+l] = ntt_wr_en[l] &&
                                      ntt_wr_bank[l][BANK_IDX_W-1:2] == g[GROUP_IDX_W-1:0];
      end
    end
  end

  always @(*) begin
    port_ready = {CLIENTS{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      port_ready = port_ready | bank_grant[b*CLIENTS+:CLIENTS];
    end
  end

  assign c_req_ready = port_ready;

  // bank groups
  wire [WORD_W-1:0] group_port_rdata[  0:CLIENTS-1][0:GROUPS-1];
  wire [WORD_W-1:0] group_lane_rdata[0:NTT_LANES-1][0:GROUPS-1];

  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group
      wire [  CLIENTS*WORD_W-1:0] port_rdata;
      wire [NTT_LANES*WORD_W-1:0] lane_rdata;

      sm_spad_group #(
          .LOGN_MAX   (LOGN_MAX),
          .L_MAX      (L_MAX),
          .BUTTERFLIES(BUTTERFLIES),
          .CLIENTS    (CLIENTS),
          .AXI_ADDR_W (AXI_ADDR_W)
      ) u_group (
          .clk         (clk),
          .rst_n       (rst_n),
          .c_req       (group_req[gg*CLIENTS+:CLIENTS]),
          .c_bank      (port_local_bank),
          .c_write     (c_req_write),
          .c_row       (port_rows),
          .c_wdata     (c_req_wdata),
          .c_grant     (bank_grant[gg*GROUP_BANKS*CLIENTS+:GROUP_BANKS*CLIENTS]),
          .c_rd_sel    (port_sel_bank),
          .c_rd_data   (port_rdata),
          .lane_rd_hit (group_rd_hit[gg*NTT_LANES+:NTT_LANES]),
          .lane_rd_bank(lane_rd_local_bank),
          .lane_rd_row (lane_rd_rows),
          .lane_wr_hit (group_wr_hit[gg*NTT_LANES+:NTT_LANES]),
          .lane_wr_bank(lane_wr_local_bank),
          .lane_wr_row (lane_wr_rows),
          .lane_wr_data(ntt_wr_data),
          .lane_rd_sel (lane_sel_bank),
          .lane_rd_data(lane_rdata)
      );

      for (gp = 0; gp < CLIENTS; gp = gp + 1) begin : g_port
        assign group_port_rdata[gp][gg] = port_rdata[gp*WORD_W+:WORD_W];
      end
      for (gl = 0; gl < NTT_LANES; gl = gl + 1) begin : g_lane
        assign group_lane_rdata[gl][gg] = lane_rdata[gl*WORD_W+:WORD_W];
      end
    end
  endgenerate

  // client read return: grant, bank access, output register
  reg [   CLIENTS-1:0] port_rd1_reg;
  reg [   CLIENTS-1:0] port_rd2_reg;
  reg [   CLIENTS-1:0] port_rd3_reg;
  reg [BANK_IDX_W-1:0] port_bank1_reg[0:CLIENTS-1];
  reg [BANK_IDX_W-1:0] port_bank2_reg[0:CLIENTS-1];
  reg [    WORD_W-1:0] port_rdata_reg[0:CLIENTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      port_rd1_reg <= {CLIENTS{1'b0}};
      port_rd2_reg <= {CLIENTS{1'b0}};
      port_rd3_reg <= {CLIENTS{1'b0}};
    end else begin
      port_rd1_reg <= c_req_valid & port_ready & ~c_req_write;
      port_rd2_reg <= port_rd1_reg;
      port_rd3_reg <= port_rd2_reg;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CLIENTS; i = i + 1) begin
      port_bank1_reg[i] <= port_bank[i];
      port_bank2_reg[i] <= port_bank1_reg[i];
      if (port_rd2_reg[i]) begin
        port_rdata_reg[i] <= group_port_rdata[i][port_bank2_reg[i][BANK_IDX_W-1:2]];
      end
    end
  end

  generate
    for (gp = 0; gp < CLIENTS; gp = gp + 1) begin : g_port_sel
      assign port_sel_bank[gp*2+:2] = port_bank2_reg[gp][1:0];
    end
  endgenerate

  // NTT read return, same latency
  reg [ NTT_LANES-1:0] lane_rd1_reg;
  reg [ NTT_LANES-1:0] lane_rd2_reg;
  reg [BANK_IDX_W-1:0] lane_bank1_reg[0:NTT_LANES-1];
  reg [BANK_IDX_W-1:0] lane_bank2_reg[0:NTT_LANES-1];
  reg [    WORD_W-1:0] lane_rdata_reg[0:NTT_LANES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_rd1_reg <= {NTT_LANES{1'b0}};
      lane_rd2_reg <= {NTT_LANES{1'b0}};
    end else begin
      lane_rd1_reg <= ntt_rd_en;
      lane_rd2_reg <= lane_rd1_reg;
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < NTT_LANES; l = l + 1) begin
      lane_bank1_reg[l] <= ntt_rd_bank[l];
      lane_bank2_reg[l] <= lane_bank1_reg[l];
      if (lane_rd2_reg[l]) begin
        lane_rdata_reg[l] <= group_lane_rdata[l][lane_bank2_reg[l][BANK_IDX_W-1:2]];
      end
    end
  end

  generate
    for (gl = 0; gl < NTT_LANES; gl = gl + 1) begin : g_lane_sel
      assign lane_sel_bank[gl*2+:2] = lane_bank2_reg[gl][1:0];
    end
  endgenerate

  // outputs
  generate
    for (gp = 0; gp < CLIENTS; gp = gp + 1) begin : g_port_out
      assign c_rd_data[gp*WORD_W+:WORD_W] = port_rdata_reg[gp];
    end
    for (gl = 0; gl < NTT_LANES; gl = gl + 1) begin : g_lane_out
      assign ntt_rd_data[gl*WORD_W+:WORD_W] = lane_rdata_reg[gl];
    end
  endgenerate

  assign c_rd_valid = port_rd3_reg;

endmodule
