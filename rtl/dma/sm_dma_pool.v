// Pool of burst IDs, lowest free ID first.
module sm_dma_pool #(
    parameter IDS  = 32,
    parameter ID_W = 5
) (
    input             clk,
    input             rst_n,
    output            avail,
    output [ID_W-1:0] pick,
    input             take,
    input             free_valid,
    input  [ID_W-1:0] free_id,
    output            all_free
);

  reg     [ IDS-1:0] busy_reg;
  reg     [ IDS-1:0] busy_next;
  reg     [ID_W-1:0] pick_id;
  integer            i;

  // lowest free ID
  always @(*) begin
    pick_id = {ID_W{1'b0}};
    for (i = IDS - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) begin
        pick_id = i[ID_W-1:0];
      end
    end
  end

  always @(*) begin
    busy_next = busy_reg;
    if (free_valid) begin
      busy_next[free_id] = 1'b0;
    end
    if (take) begin
      busy_next[pick_id] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {IDS{1'b0}};
    end else begin
      busy_reg <= busy_next;
    end
  end

  assign avail    = !(&busy_reg);
  assign pick     = pick_id;
  assign all_free = !(|busy_reg);

endmodule
