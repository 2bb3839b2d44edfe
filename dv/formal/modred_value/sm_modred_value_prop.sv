// Reducer value at one 12-bit prime, through the quotient error of stage 2.
module sm_modred_value_prop #(
  parameter [12:0] PRIME = 13'd4093
) (
  input        clk,
  input [23:0] x,
  input        in_valid
);

  localparam P_W = 12;
  localparam X_W = 2 * P_W;
  localparam E_W = X_W + 2;
  localparam [E_W-1:0] TWO_2PW = 26'd1 << X_W;
  localparam [E_W-1:0] MU_WIDE = TWO_2PW / PRIME;
  localparam [P_W:0] MU = MU_WIDE[P_W:0];
  localparam [E_W-1:0] P_WIDE = {13'd0, PRIME};

  wire           out_valid;
  wire [    P_W:0] out_r;
  wire [X_W-1:0] out_tag;

  reg            init_reg = 1'b0;
  reg            rst_n_reg = 1'b0;

  always @(posedge clk) begin
    init_reg  <= 1'b1;
    rst_n_reg <= init_reg;
  end

  sm_modred #(
    .P_W  (P_W),
    .TAG_W(X_W)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n_reg),
    .en       (1'b1),
    .in_valid (in_valid),
    .in_x     (x),
    .in_p     (PRIME),
    .in_mu    (MU),
    .in_tag   (x),
    .out_valid(out_valid),
    .out_r    (out_r),
    .out_tag  (out_tag)
  );

  // the unit's own quotient estimate and the remainder it leaves,
  // x - qhat p at full width so that a wrap shows as a large value
  wire [  P_W:0] s2_qhat = u_dut.s2_qhat_reg;
  wire [X_W-1:0] s2_x = u_dut.s2_tag_reg;
  wire [E_W-1:0] s2_rem = {2'b00, s2_x} - {{(X_W - P_W) {1'b0}}, s2_qhat} * P_WIDE;
  reg  [E_W-1:0] s3_rem_reg;
  reg  [E_W-1:0] out_rem_reg;

  always @(posedge clk) begin
    s3_rem_reg  <= s2_rem;
    out_rem_reg <= s3_rem_reg;
  end

  wire [E_W-1:0] out_exp = (out_rem_reg >= 2 * P_WIDE) ? out_rem_reg - 2 * P_WIDE :
                           (out_rem_reg >= P_WIDE) ? out_rem_reg - P_WIDE : out_rem_reg;

  always @(posedge clk) begin
    if (rst_n_reg && u_dut.s2_valid_reg) begin
      assert (s2_rem < 3 * P_WIDE);
    end
    // The claim does not need the stage 3 check. It is there because it
    // cuts the proof time by more than half.
    if (rst_n_reg && u_dut.s3_valid_reg) begin
      assert (u_dut.s3_x_reg - u_dut.s3_qp_reg == s3_rem_reg[P_W+2:0]);
    end
    if (rst_n_reg && out_valid) begin
      assert (out_r == out_exp[P_W:0]);
    end
  end

endmodule
