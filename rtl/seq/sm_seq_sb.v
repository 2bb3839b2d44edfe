// Slot scoreboard. For every data slot it counts the writers and readers
// appended in program order and those completed. A pass copies the appended
// counts of its slots when it is appended, and may start once the completed
// counts equal the copies. Writers of a slot complete in order and no reader
// can complete past a later writer, so equality is the whole test and the
// counters may wrap.
module sm_seq_sb #(
    parameter SLOTS_USED = 10,
    parameter CNT_BITS   = 6
) (
    input clk,
    input rst_n,
    input clear,

    // append
    input                  app_valid,
    input [SLOTS_USED-1:0] app_rd_mask,
    input [SLOTS_USED-1:0] app_wr_mask,

    // completions in this cycle, per slot
    input [SLOTS_USED*2-1:0] done_wr,
    input [SLOTS_USED*2-1:0] done_rd,

    // counts, slot s at [s*CNT_BITS +: CNT_BITS]
    output [SLOTS_USED*CNT_BITS-1:0] wr_app,
    output [SLOTS_USED*CNT_BITS-1:0] rd_app,
    output [SLOTS_USED*CNT_BITS-1:0] wr_cmp,
    output [SLOTS_USED*CNT_BITS-1:0] rd_cmp
);

  reg [CNT_BITS-1:0] wr_app_reg[0:SLOTS_USED-1];
  reg [CNT_BITS-1:0] rd_app_reg[0:SLOTS_USED-1];
  reg [CNT_BITS-1:0] wr_cmp_reg[0:SLOTS_USED-1];
  reg [CNT_BITS-1:0] rd_cmp_reg[0:SLOTS_USED-1];

  genvar s;
  generate
    for (s = 0; s < SLOTS_USED; s = s + 1) begin : g_slot
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          wr_app_reg[s] <= {CNT_BITS{1'b0}};
          rd_app_reg[s] <= {CNT_BITS{1'b0}};
          wr_cmp_reg[s] <= {CNT_BITS{1'b0}};
          rd_cmp_reg[s] <= {CNT_BITS{1'b0}};
        end else begin
          if (app_valid && app_wr_mask[s]) begin
            wr_app_reg[s] <= wr_app_reg[s] + 1'b1;
          end
          if (app_valid && app_rd_mask[s]) begin
            rd_app_reg[s] <= rd_app_reg[s] + 1'b1;
          end
          wr_cmp_reg[s] <= wr_cmp_reg[s] + {{(CNT_BITS - 2) {1'b0}}, done_wr[2*s+:2]};
          rd_cmp_reg[s] <= rd_cmp_reg[s] + {{(CNT_BITS - 2) {1'b0}}, done_rd[2*s+:2]};
        end
      end

      assign wr_app[s*CNT_BITS+:CNT_BITS] = wr_app_reg[s];
      assign rd_app[s*CNT_BITS+:CNT_BITS] = rd_app_reg[s];
      assign wr_cmp[s*CNT_BITS+:CNT_BITS] = wr_cmp_reg[s];
      assign rd_cmp[s*CNT_BITS+:CNT_BITS] = rd_cmp_reg[s];
    end
  endgenerate

endmodule
