// Value assertion of one sm_modred, bound by sm_modred_all_chk.sv or sm_modred_top_chk.sv.
module sm_modred_chk #(
    parameter P_W = 31
) (
    input             clk,
    input             rst_n,
    input             en,
    input             in_valid,
    input [2*P_W-1:0] in_x,
    input [    P_W:0] in_p,
    input [    P_W:0] in_mu,
    input             out_valid,
    input [    P_W:0] out_r
);

  localparam D_W = P_W + 1;
  localparam W = 2 * D_W;
  localparam STAGES = 3;
  localparam [W-1:0] ONE = 1;
  localparam [W-1:0] P_LOW = ONE << (P_W - 1);
  localparam [W-1:0] P_HIGH = ONE << P_W;
  localparam [W-1:0] X_RANGE = ONE << (2 * P_W);

  // The NTT multipliers run on every cycle, also between passes when p and mu
  // can hold anything, so we check only inputs within the reducer's contract.
  // The cover point shows that checks are made.
  wire [W-1:0] p_wide = W'(in_p);
  wire [W-1:0] mu_wide = W'(in_mu);
  wire in_contract = p_wide > P_LOW && p_wide < P_HIGH &&
                     mu_wide * p_wide <= X_RANGE && (mu_wide + ONE) * p_wide > X_RANGE;

  // expected results, one per stage
  reg [STAGES-1:0] check_reg;
  reg [2*P_W-1:0] x_reg[0:STAGES-1];
  reg [D_W-1:0] p_reg[0:STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      check_reg <= '0;
    end else if (en) begin
      check_reg <= {check_reg[STAGES-2:0], in_valid && in_contract};
    end
  end

  always @(posedge clk) begin
    if (en) begin
      x_reg[0] <= in_x;
      p_reg[0] <= in_p;
      for (int s = 1; s < STAGES; s++) begin
        x_reg[s] <= x_reg[s-1];
        p_reg[s] <= p_reg[s-1];
      end
    end
  end

  a_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_reg[STAGES-1] |-> out_valid && W'(out_r) == W'(x_reg[STAGES-1]) % W'(p_reg[STAGES-1]));

  c_value_checked :
  cover property (@(posedge clk) disable iff (!rst_n) check_reg[STAGES-1]);

endmodule
