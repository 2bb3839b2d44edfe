// Output stage of the base converter. Every cycle it takes the lazy sums of
// output primes 2k and 2k + 1, adds the overflow correction v (y - C_m), or
// the scale rounding r for SCALE_A, and reduces them mod y in two reducers.
// The per-output constants, including e = 2^62 mod y, are set up while the
// conversion block is loaded. The rotation build has no SCALE_A, so it leaves
// out the path that adds r.
module sm_scale #(
    parameter LANES = 4,
    parameter PES = 17,
    parameter M_W = 5,
    parameter CNT_W = 5,
    parameter V_W = 36,
    parameter V_SMALL_W = 5,
    parameter ROTATION = 0
) (
    input clk,
    input rst_n,
    input flush,

    input cfg_raw,

    // output prime constants: p and mu, then C_m
    input           ld_valid,
    input           ld_is_c,
    // builds with fewer outputs use the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input [M_W-1:0] ld_m,
    /* verilator lint_on UNUSEDSIGNAL */
    input [   31:0] ld_data,
    input [   31:0] ld_mu,

    // lazy sums of outputs 2k and 2k + 1 from the array
    input                        in_valid,
    input                        in_odd,
    input [             M_W-1:0] in_k,
    input [LANES*(CNT_W+62)-1:0] in_acc0,
    input [LANES*(CNT_W+62)-1:0] in_acc1,

    // overflow estimates
    input                  v_valid,
    output                 v_ready,
    input  [LANES*V_W-1:0] v_data,

    // residues
    output                out_valid,
    output                out_odd,
    output [     M_W-1:0] out_k,
    output [LANES*32-1:0] out_res0,
    output [LANES*32-1:0] out_res1
);

  localparam ACC_W = CNT_W + 62;
  localparam D_W = 30;
  localparam PIDX_W = $clog2(PES);
  localparam RED_LAT = 5;

  // per-output constants
  reg     [           31:0] p_reg                                      [    0:PES-1];
  reg     [           31:0] mu_reg                                     [    0:PES-1];
  reg     [        D_W-1:0] d_reg                                      [    0:PES-1];
  reg     [           31:0] e_reg                                      [    0:PES-1];
  reg     [           31:0] y_minus_c_reg                              [    0:PES-1];

  // e = 2^62 mod p = -(p mu) mod 2^32
  reg                       e_valid_reg;
  reg     [     PIDX_W-1:0] e_m_reg;
  reg     [           31:0] e_prod_reg;

  // S0: constant fetch for both outputs
  reg                       s0_valid_reg;
  reg                       s0_odd_reg;
  reg     [        M_W-1:0] s0_k_reg;
  reg     [LANES*ACC_W-1:0] s0_acc_reg                                 [        0:1];
  reg     [           31:0] s0_p_reg                                   [        0:1];
  reg     [           31:0] s0_mu_reg                                  [        0:1];
  reg     [        D_W-1:0] s0_d_reg                                   [        0:1];
  reg     [           31:0] s0_e_reg                                   [        0:1];
  reg     [           31:0] s0_y_minus_c_reg                           [        0:1];
  reg     [  LANES*V_W-1:0] v_reg;

  // output index along the reducers
  reg     [    RED_LAT-1:0] odd_pipe_reg;
  reg     [        M_W-1:0] k_pipe_reg                                 [0:RED_LAT-1];

  wire    [           31:0] ld_prod = ld_data * ld_mu;
  wire                      ld_pmu = ld_valid && !ld_is_c;
  wire                      take_v = in_valid && (in_k == {M_W{1'b0}});
  wire    [     PIDX_W-1:0] ld_idx = ld_m[PIDX_W-1:0];
  // builds with fewer outputs use the low bits of the limb index only
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [        M_W-1:0] m_even = {in_k[M_W-2:0], 1'b0};
  wire    [        M_W-1:0] m_odd = {in_k[M_W-2:0], 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [     PIDX_W-1:0] idx                                        [        0:1];
  wire    [   LANES*32-1:0] red_res                                    [        0:1];
  // both reducers run in lockstep, the first one stands for both
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [            1:0] red_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // p is above 2^30, so d = 2^31 - p fits 30 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [           31:0] ld_d = 32'h8000_0000 - ld_data;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                   k;

  assign idx[0] = m_even[PIDX_W-1:0];
  assign idx[1] = m_odd[PIDX_W-1:0];

  // constant load
  always @(posedge clk) begin
    if (ld_pmu) begin
      p_reg[ld_idx]  <= ld_data;
      mu_reg[ld_idx] <= ld_mu;
      d_reg[ld_idx]  <= ld_d[D_W-1:0];
    end
    if (ld_valid && ld_is_c) begin
      y_minus_c_reg[ld_idx] <= p_reg[ld_idx] - ld_data;
    end
    if (e_valid_reg) begin
      e_reg[e_m_reg] <= ~e_prod_reg + 32'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= ld_pmu;
    end
  end

  always @(posedge clk) begin
    e_m_reg    <= ld_idx;
    e_prod_reg <= ld_prod;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= in_valid;
    end
  end

  // The estimate of a group is taken with its first outputs and held for the
  // rest of the group.
  always @(posedge clk) begin
    if (take_v) begin
      v_reg <= v_data;
    end
  end

  always @(posedge clk) begin
    s0_odd_reg    <= in_odd;
    s0_k_reg      <= in_k;
    s0_acc_reg[0] <= in_acc0;
    s0_acc_reg[1] <= in_acc1;
    for (k = 0; k < 2; k = k + 1) begin
      s0_p_reg[k] <= p_reg[idx[k]];
      s0_mu_reg[k] <= mu_reg[idx[k]];
      s0_d_reg[k] <= d_reg[idx[k]];
      s0_e_reg[k] <= e_reg[idx[k]];
      s0_y_minus_c_reg[k] <= y_minus_c_reg[idx[k]];
    end
  end

  always @(posedge clk) begin
    odd_pipe_reg  <= {odd_pipe_reg[RED_LAT-2:0], s0_odd_reg};
    k_pipe_reg[0] <= s0_k_reg;
    for (k = 1; k < RED_LAT; k = k + 1) begin
      k_pipe_reg[k] <= k_pipe_reg[k-1];
    end
  end

  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_out
      sm_scale_red #(
          .LANES    (LANES),
          .CNT_W    (CNT_W),
          .V_W      (V_W),
          .V_SMALL_W(V_SMALL_W),
          .ROTATION (ROTATION)
      ) u_red (
          .clk         (clk),
          .rst_n       (rst_n),
          .flush       (flush),
          .cfg_raw     (cfg_raw),
          .in_valid    (s0_valid_reg),
          .in_acc      (s0_acc_reg[h]),
          .in_v        (v_reg),
          .in_p        (s0_p_reg[h]),
          .in_mu       (s0_mu_reg[h]),
          .in_d        (s0_d_reg[h]),
          .in_e        (s0_e_reg[h]),
          .in_y_minus_c(s0_y_minus_c_reg[h]),
          .out_valid   (red_valid[h]),
          .out_res     (red_res[h])
      );
    end
  endgenerate

  assign v_ready   = take_v && v_valid;
  assign out_valid = red_valid[0];
  assign out_odd   = odd_pipe_reg[RED_LAT-1];
  assign out_k     = k_pipe_reg[RED_LAT-1];
  assign out_res0  = red_res[0];
  assign out_res1  = red_res[1];

endmodule
