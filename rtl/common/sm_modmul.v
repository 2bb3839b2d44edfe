// Four-stage Barrett modular multiplier for 31-bit primes.
// We split the reduction so that no stage holds a 32x32 multiply followed by
// a carry-propagate add: stage 3 forms the low bits of qhat*p, and stage 4
// does the one subtraction with the r, r-p, r-2p select in parallel.
module sm_modmul #(
  parameter TAG_W = 1
) (
  input                  clk,
  input                  rst_n,
  input                  en,
  input                  in_valid,
  input      [31:0]      in_a,
  input      [31:0]      in_b,
  input      [31:0]      in_p,
  input      [31:0]      in_mu,
  input      [TAG_W-1:0] in_tag,
  output                 out_valid,
  output     [31:0]      out_r,
  output     [TAG_W-1:0] out_tag
);

  localparam R_W = 34;

  // stage 1: product
  reg              s1_valid_reg;
  reg [63:0]       s1_x_reg;
  reg [31:0]       s1_p_reg;
  reg [31:0]       s1_mu_reg;
  reg [TAG_W-1:0]  s1_tag_reg;

  // stage 2: quotient estimate
  reg              s2_valid_reg;
  reg [31:0]       s2_qhat_reg;
  reg [R_W-1:0]    s2_x_reg;
  reg [31:0]       s2_p_reg;
  reg [TAG_W-1:0]  s2_tag_reg;

  // stage 3: low bits of qhat * p
  reg              s3_valid_reg;
  reg [R_W-1:0]    s3_qp_reg;
  reg [R_W-1:0]    s3_x_reg;
  reg [31:0]       s3_p_reg;
  reg [TAG_W-1:0]  s3_tag_reg;

  // stage 4: subtract and correct
  reg              s4_valid_reg;
  reg [31:0]       s4_r_reg;
  reg [TAG_W-1:0]  s4_tag_reg;

  wire [63:0] s2_q_full = {2'b00, s1_x_reg[61:30]} * {32'd0, s1_mu_reg};
  wire [63:0] s3_qp_full = {32'd0, s2_qhat_reg} * {32'd0, s2_p_reg};

  wire [R_W-1:0] s4_p1 = {{(R_W-32){1'b0}}, s3_p_reg};
  wire [R_W-1:0] s4_p2 = {s4_p1[R_W-2:0], 1'b0};
  wire [R_W-1:0] s4_r0 = s3_x_reg - s3_qp_reg;
  wire [R_W-1:0] s4_r1 = s3_x_reg - s3_qp_reg - s4_p1;
  wire [R_W-1:0] s4_r2 = s3_x_reg - s3_qp_reg - s4_p2;
  wire [31:0] s4_sel = !s4_r2[R_W-1] ? s4_r2[31:0] :
                       !s4_r1[R_W-1] ? s4_r1[31:0] : s4_r0[31:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else if (en) begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      s1_x_reg   <= {32'd0, in_a} * {32'd0, in_b};
      s1_p_reg   <= in_p;
      s1_mu_reg  <= in_mu;
      s1_tag_reg <= in_tag;

      s2_qhat_reg <= s2_q_full[63:32];
      s2_x_reg    <= s1_x_reg[R_W-1:0];
      s2_p_reg    <= s1_p_reg;
      s2_tag_reg  <= s1_tag_reg;

      s3_qp_reg  <= s3_qp_full[R_W-1:0];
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
