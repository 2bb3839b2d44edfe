// Assertions for one MAC reducer group, bound into every sm_mac_red.
module sm_mac_red_chk (
    input            clk,
    input            rst_n,
    input            en,
    input            in_valid,
    input [8*64-1:0] in_x,
    input [    31:0] p,
    input [    31:0] mu,
    input [4*32-1:0] fold_add,
    input            out_valid,
    input [8*32-1:0] out_r
);

  localparam COEFS = 8;
  localparam SUM_W = 64;
  localparam STAGES = 4;
  localparam [SUM_W-1:0] ONE = 1;
  localparam [SUM_W-1:0] P_LOW = ONE << 30;
  localparam [SUM_W-1:0] P_HIGH = ONE << 31;
  localparam [SUM_W-1:0] X_RANGE = ONE << 62;

  // fold arm of sm_mac_red, the property of the mac_fold proof
  for (genvar k = 0; k < COEFS; k++) begin : g_fold
    wire [ 1:0] top = in_x[k*SUM_W+62+:2];
    wire [62:0] up = {1'b0, in_x[k*SUM_W+:62]} + {31'd0, fold_add[top*32+:32]};

    a_fold_unused :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !up[62]);
  end

  c_fold_high :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_x[62] && !in_x[63]);

  // sum in, residue out, four enabled cycles later
  wire [SUM_W-1:0] p_wide = SUM_W'(p);
  wire [SUM_W-1:0] mu_wide = SUM_W'(mu);
  wire in_contract = p_wide > P_LOW && p_wide < P_HIGH &&
                     mu_wide * p_wide <= X_RANGE && (mu_wide + ONE) * p_wide > X_RANGE;

  reg [STAGES-1:0] check_reg;
  reg [8*64-1:0] x_reg[0:STAGES-1];
  reg [31:0] p_reg[0:STAGES-1];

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
      p_reg[0] <= p;
      for (int s = 1; s < STAGES; s++) begin
        x_reg[s] <= x_reg[s-1];
        p_reg[s] <= p_reg[s-1];
      end
    end
  end

  for (genvar k = 0; k < COEFS; k++) begin : g_value
    a_value :
    assert property (@(posedge clk) disable iff (!rst_n)
      check_reg[STAGES-1] |-> out_valid &&
        SUM_W'(out_r[k*32+:32]) == x_reg[STAGES-1][k*SUM_W+:SUM_W] % SUM_W'(p_reg[STAGES-1]));
  end

endmodule

bind sm_mac_red sm_mac_red_chk u_sm_mac_red_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .en       (en),
    .in_valid (in_valid),
    .in_x     (in_x),
    .p        (p),
    .mu       (mu),
    .fold_add (fold_add),
    .out_valid(out_valid),
    .out_r    (out_r)
);
