// Round-robin arbiter for one scratchpad bank.
module sm_spad_arb #(
    parameter REQS = 8
) (
    input             clk,
    input             rst_n,
    input  [REQS-1:0] req,
    output [REQS-1:0] grant
);

  // requesters at or above the pointer come first
  reg  [REQS-1:0] upper_reg;

  wire [REQS-1:0] req_upper = req & upper_reg;
  wire [REQS-1:0] pick = (|req_upper) ? req_upper : req;
  wire [REQS-1:0] first = pick & (~pick + 1'b1);
  wire [REQS-1:0] upto_first = first | (first - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      upper_reg <= {REQS{1'b1}};
    end else if (|req) begin
      upper_reg <= ~upto_first;
    end
  end

  assign grant = first;

endmodule
