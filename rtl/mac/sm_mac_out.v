// Output buffer of sm_mac: one register per reducer group, each holding a
// result word until the port write queue of its output takes it. The reducers
// advance only when every held word can leave in this cycle.
module sm_mac_out #(
    parameter LOGN_MAX   = 14,
    parameter RED_GROUPS = 2
) (
    input clk,
    input rst_n,

    // pass configuration
    input [ 1:0] op,
    input        acc_in,
    // nibbles 0 to 2 name read slots only
    /* verilator lint_off UNUSEDSIGNAL */
    input [31:0] slots,
    /* verilator lint_on UNUSEDSIGNAL */

    // reduced words, tagged with accumulator and word
    input  [               RED_GROUPS-1:0] in_valid,
    input  [           RED_GROUPS*256-1:0] in_data,
    input  [RED_GROUPS*(LOGN_MAX-3+2)-1:0] in_tag,
    output                                 en,

    // port write queues
    output [               3:0] wr_valid,
    input  [               3:0] wr_ready,
    output [           4*4-1:0] wr_slot,
    output [4*(LOGN_MAX-3)-1:0] wr_word,
    output [         4*256-1:0] wr_data
);

  localparam MAC_TENSOR = 2'd0;
  localparam MAC_KEYIP = 2'd1;
  localparam PORTS = 4;
  localparam SLOT_W = 4;
  localparam WORD_W = 256;
  localparam WIDX_W = LOGN_MAX - 3;
  localparam TAG_W = WIDX_W + 2;

  integer q;
  integer r;

  // port and slot of each result
  //   TENSOR  c0, c1, c2 to ports 0, 1, 2
  //   KEYIP   acc0 and acc1 to port 3, or with acc_in to ports 0 and 1 on
  //           even words and 2 and 3 on odd ones, to balance the reads
  //   FINISH  out to port 3
  reg [1:0] port_next[0:RED_GROUPS-1];
  reg [SLOT_W-1:0] slot_next[0:RED_GROUPS-1];
  reg [1:0] acc_index;
  reg odd_word;

  always @(*) begin
    for (r = 0; r < RED_GROUPS; r = r + 1) begin
      acc_index = in_tag[r*TAG_W+WIDX_W+:2];
      odd_word  = in_tag[r*TAG_W];
      if (op == MAC_TENSOR) begin
        port_next[r] = acc_index;
        slot_next[r] = slots[(4+acc_index)*SLOT_W+:SLOT_W];
      end else if (op == MAC_KEYIP) begin
        port_next[r] = acc_in ? {odd_word, acc_index[0]} : 2'd3;
        slot_next[r] = acc_index[0] ? slots[7*SLOT_W+:SLOT_W] : slots[6*SLOT_W+:SLOT_W];
      end else begin
        port_next[r] = 2'd3;
        slot_next[r] = slots[3*SLOT_W+:SLOT_W];
      end
    end
  end

  reg [RED_GROUPS-1:0] pend_reg;
  reg [           1:0] port_reg  [0:RED_GROUPS-1];
  reg [    SLOT_W-1:0] slot_reg  [0:RED_GROUPS-1];
  reg [    WIDX_W-1:0] word_reg  [0:RED_GROUPS-1];
  reg [    WORD_W-1:0] data_reg  [0:RED_GROUPS-1];

  // one write per port and cycle, lowest register first
  reg [RED_GROUPS-1:0] take;
  reg [     PORTS-1:0] port_used;
  reg [    SLOT_W-1:0] port_slot [     0:PORTS-1];
  reg [    WIDX_W-1:0] port_word [     0:PORTS-1];
  reg [    WORD_W-1:0] port_data [     0:PORTS-1];

  always @(*) begin
    take      = {RED_GROUPS{1'b0}};
    port_used = {PORTS{1'b0}};
    for (q = 0; q < PORTS; q = q + 1) begin
      port_slot[q] = {SLOT_W{1'b0}};
      port_word[q] = {WIDX_W{1'b0}};
      port_data[q] = {WORD_W{1'b0}};
    end
    for (r = 0; r < RED_GROUPS; r = r + 1) begin
      for (q = 0; q < PORTS; q = q + 1) begin
        if (pend_reg[r] && port_reg[r] == q[1:0] && !port_used[q]) begin
          port_used[q] = 1'b1;
          port_slot[q] = slot_reg[r];
          port_word[q] = word_reg[r];
          port_data[q] = data_reg[r];
          take[r]      = wr_ready[q];
        end
      end
    end
  end

  wire drain = (pend_reg & ~take) == {RED_GROUPS{1'b0}};

  assign en = drain || in_valid == {RED_GROUPS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= {RED_GROUPS{1'b0}};
    end else if (drain) begin
      pend_reg <= in_valid;
    end else begin
      pend_reg <= pend_reg & ~take;
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < RED_GROUPS; r = r + 1) begin
      if (drain && in_valid[r]) begin
        port_reg[r] <= port_next[r];
        slot_reg[r] <= slot_next[r];
        word_reg[r] <= in_tag[r*TAG_W+:WIDX_W];
        data_reg[r] <= in_data[r*WORD_W+:WORD_W];
      end
    end
  end

  genvar gq;

  generate
    for (gq = 0; gq < PORTS; gq = gq + 1) begin : g_port
      assign wr_valid[gq] = port_used[gq];
      assign wr_slot[gq*SLOT_W+:SLOT_W] = port_slot[gq];
      assign wr_word[gq*WIDX_W+:WIDX_W] = port_word[gq];
      assign wr_data[gq*WORD_W+:WORD_W] = port_data[gq];
    end
  endgenerate

endmodule
