// Stand-in for the NTT seed engine with free stage offers, read in place of
// sm_ntt_seed by the task at N = 2^5. It accepts a pass and holds its
// descriptor like the engine, but takes a pass at any time and offers any
// stage at any time, and it may take an offer back. So sm_ntt runs every
// stage of both directions in any order. The property wrapper keeps a later
// stage's index in range of the pass that sm_ntt has loaded.
module sm_ntt_seed #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40
) (
    input clk,
    input rst_n,
    input flush,

    input         pass_valid,
    output        pass_ready,
    input  [ 3:0] pass_slot,
    input         pass_inverse,
    input  [ 4:0] pass_logn,
    input  [31:0] pass_p,
    input  [31:0] pass_mu,
    input  [31:0] pass_root,
    input  [31:0] pass_n_inv,

    output [ 3:0] desc_slot,
    output        desc_inverse,
    output [ 4:0] desc_logn,
    output [31:0] desc_p,
    output [31:0] desc_mu,

    output                      seed_valid,
    output [               3:0] seed_stage,
    input                       seed_release,
    output [BUTTERFLIES*32-1:0] seed_base,
    output [BUTTERFLIES*32-1:0] seed_base_second,
    output [              31:0] seed_step_odd,
    output [              31:0] seed_step_high,
    output [              31:0] seed_step_high_second,
    output [              31:0] seed_factor,
    output [              31:0] seed_factor_second,
    output [              31:0] seed_const,
    output [              31:0] seed_scale,

    output busy
);

  // free choices, left undriven for setundef -anyseq
  wire                      ready_free;
  wire                      offer_free;
  wire [               3:0] stage_free;
  wire [BUTTERFLIES*32-1:0] base_free;
  wire [BUTTERFLIES*32-1:0] base_second_free;
  wire [              31:0] value_free;

  reg                       accepted_reg;
  reg                       full_reg;
  reg  [               3:0] stage_reg;
  reg  [               3:0] slot_reg;
  reg                       inverse_reg;
  reg  [               4:0] logn_reg;
  reg  [              31:0] p_reg;
  reg  [              31:0] mu_reg;

  wire                      accept = pass_valid && pass_ready;
  wire                      offer = accepted_reg && !full_reg && offer_free && !flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted_reg <= 1'b0;
      full_reg     <= 1'b0;
    end else begin
      if (accept) begin
        accepted_reg <= 1'b1;
      end
      if (flush || seed_release || (full_reg && !offer_free)) begin
        full_reg <= 1'b0;
      end else if (offer) begin
        full_reg <= 1'b1;
      end
    end
    if (offer) begin
      stage_reg <= stage_free;
    end
    if (accept) begin
      slot_reg    <= pass_slot;
      inverse_reg <= pass_inverse;
      logn_reg    <= pass_logn;
      p_reg       <= pass_p;
      mu_reg      <= pass_mu;
    end
  end

  assign pass_ready = ready_free && !flush;
  assign desc_slot = slot_reg;
  assign desc_inverse = inverse_reg;
  assign desc_logn = logn_reg;
  assign desc_p = p_reg;
  assign desc_mu = mu_reg;
  assign seed_valid = full_reg;
  assign seed_stage = stage_reg;
  assign seed_base = base_free;
  assign seed_base_second = base_second_free;
  assign seed_step_odd = value_free;
  assign seed_step_high = value_free;
  assign seed_step_high_second = value_free;
  assign seed_factor = value_free;
  assign seed_factor_second = value_free;
  assign seed_const = value_free;
  assign seed_scale = value_free;
  assign busy = full_reg;

  wire unused_inputs = &{1'b0, pass_root, pass_n_inv};

endmodule
