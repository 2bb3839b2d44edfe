// Scratchpad of 32 single-port banks shared by the word clients and the NTT.
// Every bank has its own round-robin arbiter. A granted request is registered
// at the bank input, reaches the RAM in the next cycle and its read data is
// registered once more on the way out, so data returns three cycles after the
// grant. While the NTT owns its two groups, its lane accesses go straight to
// the bank input registers and no client is granted a bank there.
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

  integer                   b;
  integer                   i;
  integer                   l;

  // client decode
  wire    [     SLOT_W-1:0] port_slot                        [  0:CLIENTS-1];
  wire    [     WIDX_W-1:0] port_word                        [  0:CLIENTS-1];
  wire    [     WORD_W-1:0] port_wdata                       [  0:CLIENTS-1];
  wire    [ BANK_IDX_W-1:0] port_bank                        [  0:CLIENTS-1];
  wire    [    BANK_AW-1:0] port_row                         [  0:CLIENTS-1];
  wire    [    CLIENTS-1:0] port_blocked;

  // NTT lane decode
  wire    [ BANK_IDX_W-1:0] ntt_rd_bank                      [0:NTT_LANES-1];
  wire    [    BANK_AW-1:0] ntt_rd_row                       [0:NTT_LANES-1];
  wire    [ BANK_IDX_W-1:0] ntt_wr_bank                      [0:NTT_LANES-1];
  wire    [    BANK_AW-1:0] ntt_wr_row                       [0:NTT_LANES-1];
  wire    [     WORD_W-1:0] ntt_wdata                        [0:NTT_LANES-1];

  wire    [GROUP_IDX_W-1:0] own_group = ntt_slot[SLOT_W-1:1];

  genvar gp;
  genvar gl;
  genvar gb;

  generate
    for (gp = 0; gp < CLIENTS; gp = gp + 1) begin : g_port_decode
      assign port_slot[gp] = c_req_slot[gp*SLOT_W+:SLOT_W];
      assign port_word[gp] = c_req_word[gp*WIDX_W+:WIDX_W];
      assign port_wdata[gp] = c_req_wdata[gp*WORD_W+:WORD_W];
      assign port_bank[gp] = {port_slot[gp][SLOT_W-1:1], spad_bank(port_word[gp])};
      assign port_row[gp] = spad_row(port_slot[gp][0], port_word[gp]);
      assign port_blocked[gp] = ntt_own &&
                                (port_slot[gp][SLOT_W-1:1] == own_group ||
                                 port_slot[gp][SLOT_W-1:1] == OWN_ALT_GROUP);
    end

    for (gl = 0; gl < NTT_LANES; gl = gl + 1) begin : g_lane_decode
      wire [WIDX_W-1:0] rd_word = ntt_rd_word[gl*WIDX_W+:WIDX_W];
      wire [WIDX_W-1:0] wr_word = ntt_wr_word[gl*WIDX_W+:WIDX_W];
      assign ntt_rd_bank[gl] = {(ntt_rd_alt[gl] ? OWN_ALT_GROUP : own_group), spad_bank(rd_word)};
      assign ntt_rd_row[gl]  = spad_row(ntt_slot[0], rd_word);
      assign ntt_wr_bank[gl] = {(ntt_wr_alt[gl] ? OWN_ALT_GROUP : own_group), spad_bank(wr_word)};
      assign ntt_wr_row[gl]  = spad_row(ntt_slot[0], wr_word);
      assign ntt_wdata[gl]   = ntt_wr_data[gl*WORD_W+:WORD_W];
    end
  endgenerate

  // per-bank requests and round-robin grants
  reg  [BANKS*CLIENTS-1:0] bank_req;
  wire [BANKS*CLIENTS-1:0] bank_grant;
  reg  [      CLIENTS-1:0] port_ready;

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      for (i = 0; i < CLIENTS; i = i + 1) begin
        bank_req[b*CLIENTS+i] = c_req_valid[i] && !port_blocked[i] &&
                                   port_bank[i] == b[BANK_IDX_W-1:0];
      end
    end
  end

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_arb
      sm_spad_arb #(
          .REQS(CLIENTS)
      ) u_arb (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (bank_req[gb*CLIENTS+:CLIENTS]),
          .grant(bank_grant[gb*CLIENTS+:CLIENTS])
      );
    end
  endgenerate

  always @(*) begin
    port_ready = {CLIENTS{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      port_ready = port_ready | bank_grant[b*CLIENTS+:CLIENTS];
    end
  end

  assign c_req_ready = port_ready;

  // bank input selection
  reg               bank_en_next   [0:BANKS-1];
  reg               bank_we_next   [0:BANKS-1];
  reg [BANK_AW-1:0] bank_row_next  [0:BANKS-1];
  reg [ WORD_W-1:0] bank_wdata_next[0:BANKS-1];

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_en_next[b]    = 1'b0;
      bank_we_next[b]    = 1'b0;
      bank_row_next[b]   = {BANK_AW{1'b0}};
      bank_wdata_next[b] = {WORD_W{1'b0}};

      for (i = 0; i < CLIENTS; i = i + 1) begin
        if (bank_grant[b*CLIENTS+i]) begin
          bank_en_next[b]    = 1'b1;
          bank_we_next[b]    = c_req_write[i];
          bank_row_next[b]   = port_row[i];
          bank_wdata_next[b] = port_wdata[i];
        end
      end

      for (l = 0; l < NTT_LANES; l = l + 1) begin
        if (ntt_rd_en[l] && ntt_rd_bank[l] == b[BANK_IDX_W-1:0]) begin
          bank_en_next[b]  = 1'b1;
          bank_we_next[b]  = 1'b0;
          bank_row_next[b] = ntt_rd_row[l];
        end
        if (ntt_wr_en[l] && ntt_wr_bank[l] == b[BANK_IDX_W-1:0]) begin
          bank_en_next[b]    = 1'b1;
          bank_we_next[b]    = 1'b1;
          bank_row_next[b]   = ntt_wr_row[l];
          bank_wdata_next[b] = ntt_wdata[l];
        end
      end
    end
  end

  // bank input registers
  reg                bank_en_reg   [0:BANKS-1];
  reg                bank_we_reg   [0:BANKS-1];
  reg  [BANK_AW-1:0] bank_row_reg  [0:BANKS-1];
  reg  [ WORD_W-1:0] bank_wdata_reg[0:BANKS-1];
  wire [ WORD_W-1:0] bank_rdata    [0:BANKS-1];

  always @(posedge clk) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      if (!rst_n) begin
        bank_en_reg[b] <= 1'b0;
      end else begin
        bank_en_reg[b] <= bank_en_next[b];
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < BANKS; b = b + 1) begin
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
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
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
        port_rdata_reg[i] <= bank_rdata[port_bank2_reg[i]];
      end
    end
  end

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
        lane_rdata_reg[l] <= bank_rdata[lane_bank2_reg[l]];
      end
    end
  end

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
