// Transfer table: counts the bursts of each transfer in flight and reports
// its completion. An entry is opened by the first burst of a transfer and
// closes once the last burst has been issued and every burst has retired.
// A transfer cut short by abort closes without a done pulse.
module sm_dma_xtab #(
    parameter XTAG_W = 8,
    parameter ENTS   = 32,
    parameter ENT_W  = 5,
    parameter CNT_W  = 7
) (
    input clk,
    input rst_n,

    // free entry for the next transfer
    output             avail,
    output [ENT_W-1:0] pick,

    // burst issued, opening the entry on the first burst
    input              burst_valid,
    input              burst_open,
    input [ ENT_W-1:0] burst_entry,
    input              burst_last,
    input              burst_port,
    input [XTAG_W-1:0] burst_tag,

    // transfers dropped by abort, one per port
    input [        1:0] drop_valid,
    input [2*ENT_W-1:0] drop_entry,

    // burst retired
    input             retire_valid,
    input [ENT_W-1:0] retire_entry,

    output reg              done_valid,
    output reg              done_port,
    output reg [XTAG_W-1:0] done_tag,
    output                  all_free
);

  reg     [  ENTS-1:0] busy_reg;
  reg     [  ENTS-1:0] issued_reg;
  reg     [  ENTS-1:0] dropped_reg;
  reg     [  ENTS-1:0] port_reg;
  reg     [ CNT_W-1:0] count_reg   [0:ENTS-1];
  reg     [XTAG_W-1:0] tag_reg     [0:ENTS-1];
  reg     [ ENT_W-1:0] pick_entry;
  integer              i;
  integer              j;

  // lowest free entry
  always @(*) begin
    pick_entry = {ENT_W{1'b0}};
    for (i = ENTS - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) begin
        pick_entry = i[ENT_W-1:0];
      end
    end
  end

  // per-entry events
  reg [ENTS-1:0] inc;
  reg [ENTS-1:0] dec;
  reg [ENTS-1:0] drop;

  always @(*) begin
    for (j = 0; j < ENTS; j = j + 1) begin
      inc[j] = burst_valid && (burst_entry == j[ENT_W-1:0]);
      dec[j] = retire_valid && (retire_entry == j[ENT_W-1:0]);
      drop[j] = (drop_valid[0] && (drop_entry[0+:ENT_W] == j[ENT_W-1:0])) ||
                (drop_valid[1] && (drop_entry[ENT_W+:ENT_W] == j[ENT_W-1:0]));
    end
  end

  // entry state
  genvar e;
  generate
    for (e = 0; e < ENTS; e = e + 1) begin : g_entry
      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg[e]    <= 1'b0;
          issued_reg[e]  <= 1'b0;
          dropped_reg[e] <= 1'b0;
          count_reg[e]   <= {CNT_W{1'b0}};
        end else if (inc[e] && burst_open) begin
          busy_reg[e]    <= 1'b1;
          issued_reg[e]  <= burst_last;
          dropped_reg[e] <= 1'b0;
          count_reg[e]   <= {{(CNT_W - 1) {1'b0}}, 1'b1};
        end else begin
          if (busy_reg[e] && issued_reg[e] && (count_reg[e] == {CNT_W{1'b0}})) begin
            busy_reg[e] <= 1'b0;
          end
          if ((inc[e] && burst_last) || drop[e]) begin
            issued_reg[e] <= 1'b1;
          end
          if (drop[e]) begin
            dropped_reg[e] <= 1'b1;
          end
          if (inc[e] && !dec[e]) begin
            count_reg[e] <= count_reg[e] + 1'b1;
          end else if (dec[e] && !inc[e]) begin
            count_reg[e] <= count_reg[e] - 1'b1;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (burst_valid && burst_open) begin
      port_reg[burst_entry] <= burst_port;
      tag_reg[burst_entry]  <= burst_tag;
    end
  end

  // completion on the retirement of the last burst
  wire retire_last = retire_valid && issued_reg[retire_entry] &&
                     !dropped_reg[retire_entry] &&
                     (count_reg[retire_entry] == {{(CNT_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= retire_last;
    end
  end

  always @(posedge clk) begin
    done_port <= port_reg[retire_entry];
    done_tag  <= tag_reg[retire_entry];
  end

  assign avail    = !(&busy_reg);
  assign pick     = pick_entry;
  assign all_free = !(|busy_reg);

endmodule
