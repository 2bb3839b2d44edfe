// Reducer range at one 12-bit prime, for every double-width input.
module sm_modred_prop #(
  parameter [12:0] PRIME = 13'd4093
) (
  input        clk,
  input [23:0] x,
  input        in_valid
);

  localparam P_W = 12;
  localparam LAT = 3;
  localparam [25:0] TWO_2PW = 26'd1 << (2 * P_W);
  localparam [25:0] MU_WIDE = TWO_2PW / PRIME;
  localparam [12:0] MU = MU_WIDE[12:0];

  wire        out_valid;
  wire [12:0] out_r;
  wire [23:0] out_tag;

  reg         init_reg = 1'b0;
  reg         rst_n_reg = 1'b0;

  always @(posedge clk) begin
    init_reg  <= 1'b1;
    rst_n_reg <= init_reg;
  end

  sm_modred #(
    .P_W  (P_W),
    .TAG_W(24)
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

`ifdef CHECK_VALUE
  wire [23:0] exp_r = out_tag % {11'd0, PRIME};
`endif

  always @(posedge clk) begin
    if (rst_n_reg && out_valid) begin
      assert (out_r < PRIME);
`ifdef CHECK_VALUE
      assert (out_r == exp_r[12:0]);
`endif
    end
  end

endmodule
