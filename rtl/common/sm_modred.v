// Barrett reduction of a double-width product, stages 2 to 4 of sm_modmul.
// Stage 2 estimates the quotient, stage 3 forms only the low bits of qhat*p,
// and stage 4 does the one subtraction with the r, r-p, r-2p select in
// parallel, so no stage holds a multiply followed by a carry-propagate add.
// x must be below 2^(2 P_W); 2^(P_W-1) < p < 2^P_W and mu = floor(2^(2 P_W)/p).
module sm_modred #(
    parameter P_W   = 31,
    parameter TAG_W = 1
) (
    input              clk,
    input              rst_n,
    input              en,
    input              in_valid,
    input  [2*P_W-1:0] in_x,
    input  [    P_W:0] in_p,
    input  [    P_W:0] in_mu,
    input  [TAG_W-1:0] in_tag,
    output             out_valid,
    output [    P_W:0] out_r,
    output [TAG_W-1:0] out_tag
);

  localparam D_W = P_W + 1;
  localparam X_W = 2 * D_W;
  localparam R_W = P_W + 3;

  // stage 2: quotient estimate
  reg s2_valid_reg;
  reg [D_W-1:0] s2_qhat_reg;
  reg [R_W-1:0] s2_x_reg;
  reg [D_W-1:0] s2_p_reg;
  reg [TAG_W-1:0] s2_tag_reg;

  // stage 3: low bits of qhat * p
  reg s3_valid_reg;
  reg [R_W-1:0] s3_qp_reg;
  reg [R_W-1:0] s3_x_reg;
  reg [D_W-1:0] s3_p_reg;
  reg [TAG_W-1:0] s3_tag_reg;

  // stage 4: subtract and correct
  reg s4_valid_reg;
  reg [D_W-1:0] s4_r_reg;
  reg [TAG_W-1:0] s4_tag_reg;

  wire [D_W-1:0] s2_x_top = in_x[2*P_W-1:P_W-1];

  // Only the upper half of the quotient product is used. The product qhat*p
  // is formed at R_W bits, which is all that r depends on.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [X_W-1:0] s2_q_full = s2_x_top * in_mu;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [R_W-1:0] s3_qp_low = s2_qhat_reg * s2_p_reg;

  wire [R_W-1:0] s4_p1 = {{(R_W - D_W) {1'b0}}, s3_p_reg};
  wire [R_W-1:0] s4_p2 = {s4_p1[R_W-2:0], 1'b0};

  // r lies in [0, 3p), so r itself never needs its top bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [R_W-1:0] s4_r0 = s3_x_reg - s3_qp_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [R_W-1:0] s4_r1 = s3_x_reg - s3_qp_reg - s4_p1;
  wire [R_W-1:0] s4_r2 = s3_x_reg - s3_qp_reg - s4_p2;
  wire [D_W-1:0] s4_sel = !s4_r2[R_W-1] ? s4_r2[D_W-1:0] :
                          !s4_r1[R_W-1] ? s4_r1[D_W-1:0] : s4_r0[D_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else if (en) begin
      s2_valid_reg <= in_valid;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      s2_qhat_reg <= s2_q_full[2*D_W-1:D_W];
      s2_x_reg    <= in_x[R_W-1:0];
      s2_p_reg    <= in_p;
      s2_tag_reg  <= in_tag;

      s3_qp_reg  <= s3_qp_low;
      s3_x_reg   <= s2_x_reg;
      s3_p_reg   <= s2_p_reg;
      s3_tag_reg <= s2_tag_reg;

      s4_r_reg   <= s4_sel;
      s4_tag_reg <= s3_tag_reg;
    end
  end

  assign out_valid = s4_valid_reg;
  assign out_r     = s4_r_reg;
  assign out_tag   = s4_tag_reg;

endmodule
