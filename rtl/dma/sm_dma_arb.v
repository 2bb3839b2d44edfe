// Round-robin arbiter. The request after the last grant wins.
module sm_dma_arb #(
    parameter N = 3
) (
    input          clk,
    input          rst_n,
    input  [N-1:0] req,
    output [N-1:0] grant
);

  reg     [N-1:0] last_reg;
  reg     [N-1:0] above;
  reg             seen;
  integer         i;

  // requests above the last grant
  always @(*) begin
    seen = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      above[i] = seen;
      seen     = seen || last_reg[i];
    end
  end

  wire [N-1:0] req_above = req & above;
  wire [N-1:0] pool = (|req_above) ? req_above : req;
  wire [N-1:0] first = pool & (~pool + 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg <= {1'b1, {(N - 1) {1'b0}}};
    end else if (|req) begin
      last_reg <= first;
    end
  end

  assign grant = first;

endmodule
