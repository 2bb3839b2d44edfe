// Linear array of output processing elements. Every element sees the same
// input coefficients and multiplies them by its own constant. For SCALE_A the
// diagonal steps after the q inputs address one element each. At the end of a
// group all sums are loaded into the result chain together and shifted out two
// outputs per cycle, so groups must come at least n'/2 cycles apart.
module sm_bconv_array #(
    parameter LANES = 4,
    parameter PES = 17,
    parameter CONSTS = 16,
    parameter CIDX_W = 4,
    parameter CNT_W = 5,
    parameter STEP_W = 6,
    parameter M_W = 5
) (
    input clk,
    input rst_n,
    input flush,

    // pass shape
    input [STEP_W-1:0] cfg_n,
    input [   M_W-1:0] cfg_nout,
    input              cfg_raw,

    // constant load
    input              ld_valid,
    input [   M_W-1:0] ld_pe,
    input [CIDX_W-1:0] ld_idx,
    input [      31:0] ld_data,

    // input bus
    input                in_valid,
    input [  STEP_W-1:0] in_step,
    input                in_first,
    input                in_last,
    input [LANES*32-1:0] in_y,

    // results, output primes 2k and 2k + 1 per cycle
    output                        out_valid,
    output                        out_odd,
    output [             M_W-1:0] out_k,
    output [LANES*(CNT_W+62)-1:0] out_acc0,
    output [LANES*(CNT_W+62)-1:0] out_acc1
);

  localparam ACC_W = CNT_W + 62;

  // bus stage 1: element select and constant index
  reg                    d1_valid_reg;
  reg                    d1_first_reg;
  reg                    d1_last_reg;
  reg                    d1_diag_reg;
  reg  [     STEP_W-1:0] d1_sel_reg;
  reg  [     CIDX_W-1:0] d1_cidx_reg;
  reg  [   LANES*32-1:0] d1_y_reg;

  // bus stage 2: balances the path against the fraction estimate
  reg                    d2_valid_reg;
  reg                    d2_first_reg;
  reg                    d2_last_reg;
  reg                    d2_diag_reg;
  reg  [     STEP_W-1:0] d2_sel_reg;
  reg  [     CIDX_W-1:0] d2_cidx_reg;
  reg  [   LANES*32-1:0] d2_y_reg;

  // drain
  reg                    drain_valid_reg;
  reg  [        M_W-1:0] drain_k_reg;

  wire                   in_diag = cfg_raw && (in_step >= cfg_n);
  wire [     STEP_W-1:0] in_sel = in_step - cfg_n;
  wire [     CIDX_W-1:0] in_cidx = in_diag ? cfg_n[CIDX_W-1:0] : in_step[CIDX_W-1:0];

  // Every element finishes a group in the same cycle, element 0 stands for all.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        PES-1:0] pe_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES*ACC_W-1:0] chain                                                       [0:PES+1];
  wire [        M_W-1:0] pairs_last = (cfg_nout - 1'b1) >> 1;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      d1_valid_reg <= 1'b0;
      d2_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= in_valid;
      d2_valid_reg <= d1_valid_reg;
    end
  end

  always @(posedge clk) begin
    d1_first_reg <= in_first;
    d1_last_reg  <= in_last;
    d1_diag_reg  <= in_diag;
    d1_sel_reg   <= in_sel;
    d1_cidx_reg  <= in_cidx;
    d1_y_reg     <= in_y;

    d2_first_reg <= d1_first_reg;
    d2_last_reg  <= d1_last_reg;
    d2_diag_reg  <= d1_diag_reg;
    d2_sel_reg   <= d1_sel_reg;
    d2_cidx_reg  <= d1_cidx_reg;
    d2_y_reg     <= d1_y_reg;
  end

  assign chain[PES]   = {(LANES * ACC_W) {1'b0}};
  assign chain[PES+1] = {(LANES * ACC_W) {1'b0}};

  genvar m;
  generate
    for (m = 0; m < PES; m = m + 1) begin : g_pe
      wire use_m = !d2_diag_reg || (d2_sel_reg == m);
      wire ld_m = ld_valid && (ld_pe == m);

      sm_bconv_pe #(
          .LANES (LANES),
          .CONSTS(CONSTS),
          .CIDX_W(CIDX_W),
          .CNT_W (CNT_W)
      ) u_pe (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .ld_en    (ld_m),
          .ld_idx   (ld_idx),
          .ld_data  (ld_data),
          .in_valid (d2_valid_reg),
          .in_use   (use_m),
          .in_first (d2_first_reg),
          .in_last  (d2_last_reg),
          .in_cidx  (d2_cidx_reg),
          .in_y     (d2_y_reg),
          .done     (pe_done[m]),
          .chain_in (chain[m+2]),
          .chain_out(chain[m])
      );
    end
  endgenerate

  // drain the chain after every group
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_valid_reg <= 1'b0;
      drain_k_reg     <= {M_W{1'b0}};
    end else if (pe_done[0]) begin
      drain_valid_reg <= 1'b1;
      drain_k_reg     <= {M_W{1'b0}};
    end else if (drain_valid_reg) begin
      drain_valid_reg <= (drain_k_reg != pairs_last);
      drain_k_reg     <= drain_k_reg + 1'b1;
    end
  end

  assign out_valid = drain_valid_reg;
  assign out_odd   = (drain_k_reg != pairs_last) || !cfg_nout[0];
  assign out_k     = drain_k_reg;
  assign out_acc0  = chain[0];
  assign out_acc1  = chain[1];

endmodule
