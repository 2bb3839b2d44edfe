// Assertions for sm_spad, bound into every instance.
module sm_spad_chk #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40,
    parameter CLIENTS = 8
) (
    input                                  clk,
    input                                  rst_n,
    input [                   CLIENTS-1:0] c_req_valid,
    input [                   CLIENTS-1:0] c_req_ready,
    input [                   CLIENTS-1:0] c_req_write,
    input [                 CLIENTS*4-1:0] c_req_slot,
    input [      CLIENTS*(LOGN_MAX-3)-1:0] c_req_word,
    input [               CLIENTS*256-1:0] c_req_wdata,
    input [                   CLIENTS-1:0] c_rd_valid,
    input                                  ntt_own,
    input [                           3:0] ntt_slot,
    input [             BUTTERFLIES/4-1:0] ntt_rd_en,
    input [             BUTTERFLIES/4-1:0] ntt_rd_alt,
    input [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] ntt_rd_word,
    input [             BUTTERFLIES/4-1:0] ntt_wr_en,
    input [             BUTTERFLIES/4-1:0] ntt_wr_alt,
    input [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] ntt_wr_word,
    input [                32*CLIENTS-1:0] bank_grant
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_IDX_W = 5;
  localparam WAIT_W = 8;

  function automatic [BANK_IDX_W-1:0] lane_bank(input alt, input [WIDX_W-1:0] word);
    lane_bank = {(alt ? 3'(NTT_GROUP) : ntt_slot[3:1]), spad_bank(word)};
  endfunction

  function automatic in_owned(input [2:0] group);
    in_owned = ntt_own && (group == ntt_slot[3:1] || group == 3'(NTT_GROUP));
  endfunction

  // requests per bank, decoded here from the ports
  logic [BANKS*CLIENTS-1:0] bank_req;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < CLIENTS; i++) begin
        bank_req[b*CLIENTS+i] = c_req_valid[i] && !in_owned(c_req_slot[i*SLOT_W+1+:3]) &&
            {c_req_slot[i*SLOT_W+1+:3], spad_bank(c_req_word[i*WIDX_W+:WIDX_W])} == b;
      end
    end
  end

  // accesses per bank in this cycle, clients and NTT lanes together
  logic [4:0] bank_hits[BANKS];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_hits[b] = 5'($countones(bank_grant[b*CLIENTS+:CLIENTS]));
      for (int l = 0; l < NTT_LANES; l++) begin
        if (ntt_rd_en[l] && lane_bank(ntt_rd_alt[l], ntt_rd_word[l*WIDX_W+:WIDX_W]) == b)
          bank_hits[b] = bank_hits[b] + 5'd1;
        if (ntt_wr_en[l] && lane_bank(ntt_wr_alt[l], ntt_wr_word[l*WIDX_W+:WIDX_W]) == b)
          bank_hits[b] = bank_hits[b] + 5'd1;
      end
    end
  end

  generate
    for (genvar gb = 0; gb < BANKS; gb++) begin : g_bank
      wire [CLIENTS-1:0] req = bank_req[gb*CLIENTS+:CLIENTS];
      wire [CLIENTS-1:0] grant = bank_grant[gb*CLIENTS+:CLIENTS];

      a_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) bank_hits[gb] <= 5'd1);

      a_grant_requested :
      assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

      a_work_conserving :
      assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> $onehot(grant));
    end

    for (genvar gp = 0; gp < CLIENTS; gp++) begin : g_port
      wire  [SLOT_W-1:0] slot = c_req_slot[gp*SLOT_W+:SLOT_W];
      wire               blocked = in_owned(slot[3:1]);
      logic [WAIT_W-1:0] wait_count;

      always_ff @(posedge clk) begin
        if (!rst_n || !c_req_valid[gp] || c_req_ready[gp]) wait_count <= '0;
        else if (!blocked) wait_count <= wait_count + 1'b1;
      end

      a_ready_needs_valid :
      assert property (@(posedge clk) disable iff (!rst_n) c_req_ready[gp] |-> c_req_valid[gp]);

      a_not_in_owned :
      assert property (@(posedge clk) disable iff (!rst_n) c_req_ready[gp] |-> !blocked);

      // the clients' duty, checked here for every port
      a_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
        c_req_valid[gp] && !c_req_ready[gp] |=>
          c_req_valid[gp] && $stable(
          c_req_write[gp]
      ) && $stable(
          c_req_slot[gp*SLOT_W+:SLOT_W]
      ) && $stable(
          c_req_word[gp*WIDX_W+:WIDX_W]
      ) && $stable(
          c_req_wdata[gp*WORD_W+:WORD_W]
      ));

      // round robin: every other port is granted once at most
      a_fair :
      assert property (@(posedge clk) disable iff (!rst_n) wait_count < WAIT_W'(CLIENTS));

      a_read_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
        c_req_valid[gp] && c_req_ready[gp] && !c_req_write[gp] |-> ##3 c_rd_valid[gp]);

      a_no_stray_data :
      assert property (@(posedge clk) disable iff (!rst_n) c_rd_valid[gp] |-> $past(
          c_req_valid[gp] && c_req_ready[gp] && !c_req_write[gp], 3
      ));
    end
  endgenerate

  a_ntt_rd_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ntt_rd_en != '0 |-> ntt_own);

  a_ntt_wr_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ntt_wr_en != '0 |-> ntt_own);

  // A change of ntt_slot under continued ownership is legal: sm_ntt starts its
  // next pass once the previous pass's writes are out (sm_ntt_chk checks it),
  // and the bank of each access is taken from ntt_slot in its own cycle.


  // test plan cover points
  c_ntt_own_client_waits :
  cover property (@(posedge clk) disable iff (!rst_n) ntt_own && (|(c_req_valid & ~c_req_ready)));

endmodule

bind sm_spad sm_spad_chk #(
    .LOGN_MAX   (LOGN_MAX),
    .L_MAX      (L_MAX),
    .BUTTERFLIES(BUTTERFLIES),
    .AXI_ADDR_W (AXI_ADDR_W),
    .CLIENTS    (CLIENTS)
) u_sm_spad_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .c_req_valid(c_req_valid),
    .c_req_ready(c_req_ready),
    .c_req_write(c_req_write),
    .c_req_slot (c_req_slot),
    .c_req_word (c_req_word),
    .c_req_wdata(c_req_wdata),
    .c_rd_valid (c_rd_valid),
    .ntt_own    (ntt_own),
    .ntt_slot   (ntt_slot),
    .ntt_rd_en  (ntt_rd_en),
    .ntt_rd_alt (ntt_rd_alt),
    .ntt_rd_word(ntt_rd_word),
    .ntt_wr_en  (ntt_wr_en),
    .ntt_wr_alt (ntt_wr_alt),
    .ntt_wr_word(ntt_wr_word),
    .bank_grant (bank_grant)
);
