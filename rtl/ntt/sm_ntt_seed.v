// Seed engine of the twiddle generator. When a pass is accepted it squares
// the root into the table T[i] = root^(2^i), then runs the stage program one
// stage ahead of the butterflies, which computes the per-butterfly chain
// bases and the chain factors of the next stage with a single Barrett
// multiplier. A pending bit per register holds an operation back until its
// operands have been written. A fused transfer runs the stage program twice,
// once per stage, into two sets of seeds.
module sm_ntt_seed #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // kept with the common unit parameter list that sm_defs.vh expects
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input clk,
    input rst_n,
    input flush,

    // pass queue head
    input         pass_valid,
    output        pass_ready,
    input  [ 3:0] pass_slot,
    input         pass_inverse,
    input  [ 4:0] pass_logn,
    input  [31:0] pass_p,
    input  [31:0] pass_mu,
    input  [31:0] pass_root,
    input  [31:0] pass_n_inv,

    // pass being prepared
    output [ 3:0] desc_slot,
    output        desc_inverse,
    output [ 4:0] desc_logn,
    output [31:0] desc_p,
    output [31:0] desc_mu,

    // seeds of the next stage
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

  // the shared definitions are included whole, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  `include "ntt/sm_ntt_seed.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */


  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_TABLE = 3'd1;
  localparam [STATE_W-1:0] ST_WAIT = 3'd2;
  localparam [STATE_W-1:0] ST_PROGRAM = 3'd3;
  localparam [STATE_W-1:0] ST_RETIRE = 3'd4;

  reg  [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  reg  [   PC_W-1:0] pc_reg;
  reg  [   PC_W-1:0] pc_next;
  reg  [        3:0] stage_reg;
  reg  [        3:0] stage_next;
  reg                half_reg;
  reg                half_next;
  reg  [        4:0] inflight_reg;
  reg                full_reg;
  reg                full_next;
  reg  [        3:0] full_stage_reg;
  reg  [   REGS-1:0] pending_reg;

  reg  [        3:0] slot_reg;
  reg                inverse_reg;
  reg  [        4:0] logn_reg;
  reg  [       31:0] p_reg;
  reg  [       31:0] mu_reg;
  reg  [       31:0] root_reg;
  reg  [       31:0] n_inv_reg;

  // operation at pc
  wire               g_last;
  wire               g_fused;
  wire               at_end;
  wire               op_valid;
  wire [  REG_W-1:0] op_a;
  wire [  REG_W-1:0] op_b;
  wire [  DST_W-1:0] op_dst;

  sm_ntt_seed_decode #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_decode (
      .logn       (logn_reg),
      .inverse    (inverse_reg),
      .stage      (stage_reg),
      .second     (half_reg),
      .table_phase(state_reg == ST_TABLE),
      .pc         (pc_reg),
      .last       (g_last),
      .fused      (g_fused),
      .at_end     (at_end),
      .op_valid   (op_valid),
      .op_a       (op_a),
      .op_b       (op_b),
      .op_dst     (op_dst)
  );

  function source_pending;
    input [REG_W-1:0] index;
    input [REGS-1:0] pending;
    begin
      source_pending = (index < REGS) ? pending[index] : 1'b0;
    end
  endfunction

  wire running = (state_reg == ST_TABLE) || (state_reg == ST_PROGRAM);
  wire stalled = source_pending(op_a, pending_reg) || source_pending(op_b, pending_reg);
  wire issue = running && !at_end && op_valid && !stalled;
  wire advance = running && !at_end && (!op_valid || !stalled);

  // register file and seeds
  wire [31:0] read_a_value;
  wire [31:0] read_b_value;
  wire [31:0] wb_value;
  wire wb_valid;
  wire [DST_W-1:0] wb_dst;
  wire wb_half;

  sm_ntt_seed_file #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_file (
      .clk                  (clk),
      .read_a               (op_a),
      .read_b               (op_b),
      .root                 (root_reg),
      .n_inv                (n_inv_reg),
      .read_a_value         (read_a_value),
      .read_b_value         (read_b_value),
      .wb_valid             (wb_valid),
      .wb_dst               (wb_dst),
      .wb_half              (wb_half),
      .wb_value             (wb_value),
      .seed_base            (seed_base),
      .seed_base_second     (seed_base_second),
      .seed_step_odd        (seed_step_odd),
      .seed_step_high       (seed_step_high),
      .seed_step_high_second(seed_step_high_second),
      .seed_factor          (seed_factor),
      .seed_factor_second   (seed_factor_second),
      .seed_const           (seed_const),
      .seed_scale           (seed_scale)
  );

  // operands are registered ahead of the multiplier to keep the register
  // file read out of the product stage
  reg issued_reg;
  reg [31:0] operand_a_reg;
  reg [31:0] operand_b_reg;
  reg [DST_W-1:0] issued_dst_reg;
  reg issued_half_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= 1'b0;
    end else begin
      issued_reg <= issue;
    end
  end

  always @(posedge clk) begin
    operand_a_reg   <= read_a_value;
    operand_b_reg   <= read_b_value;
    issued_dst_reg  <= op_dst;
    issued_half_reg <= half_reg;
  end

  // multiplier
  sm_modmul #(
      .TAG_W(DST_W + 1)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (issued_reg),
      .in_a     (operand_a_reg),
      .in_b     (operand_b_reg),
      .in_p     (p_reg),
      .in_mu    (mu_reg),
      .in_tag   ({issued_half_reg, issued_dst_reg}),
      .out_valid(wb_valid),
      .out_r    (wb_value),
      .out_tag  ({wb_half, wb_dst})
  );

  // sequencing
  wire accept = pass_valid && (state_reg == ST_IDLE) && !flush;
  wire retired = (inflight_reg == 5'd0);

  always @* begin
    state_next = state_reg;
    pc_next = pc_reg;
    stage_next = stage_reg;
    half_next = half_reg;
    full_next = full_reg;
    if (seed_release) begin
      full_next = 1'b0;
    end
    if (advance) begin
      pc_next = pc_reg + 1'b1;
    end
    case (state_reg)
      ST_IDLE: begin
        if (accept) begin
          state_next = ST_TABLE;
          pc_next = {PC_W{1'b0}};
          stage_next = 4'd0;
        end
      end
      ST_TABLE: begin
        if (at_end) begin
          state_next = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (!full_reg && retired) begin
          state_next = ST_PROGRAM;
          pc_next = {PC_W{1'b0}};
          half_next = 1'b0;
        end
      end
      ST_PROGRAM: begin
        if (at_end) begin
          state_next = ST_RETIRE;
        end
      end
      ST_RETIRE: begin
        if (retired && g_fused && !half_reg) begin
          state_next = ST_PROGRAM;
          pc_next = {PC_W{1'b0}};
          half_next = 1'b1;
        end else if (retired) begin
          full_next  = 1'b1;
          stage_next = stage_reg + 1'b1;
          state_next = g_last ? ST_IDLE : ST_WAIT;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
    if (flush) begin
      state_next = ST_IDLE;
      full_next  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      pc_reg <= {PC_W{1'b0}};
      stage_reg <= 4'd0;
      half_reg <= 1'b0;
      full_reg <= 1'b0;
      full_stage_reg <= 4'd0;
      inflight_reg <= 5'd0;
      pending_reg <= {REGS{1'b0}};
    end else begin
      state_reg <= state_next;
      pc_reg <= pc_next;
      stage_reg <= stage_next;
      half_reg <= half_next;
      full_reg <= full_next;
      if (state_reg == ST_RETIRE && state_next != ST_PROGRAM && retired) begin
        full_stage_reg <= stage_reg;
      end
      inflight_reg <= inflight_reg + {4'd0, issue} - {4'd0, wb_valid};
      if (issue && op_dst < REGS) begin
        pending_reg[op_dst[REG_W-1:0]] <= 1'b1;
      end
      if (wb_valid && wb_dst < REGS) begin
        pending_reg[wb_dst[REG_W-1:0]] <= 1'b0;
      end
    end
  end

  // pass descriptor
  always @(posedge clk) begin
    if (accept) begin
      slot_reg <= pass_slot;
      inverse_reg <= pass_inverse;
      logn_reg <= pass_logn;
      p_reg <= pass_p;
      mu_reg <= pass_mu;
      root_reg <= pass_root;
      n_inv_reg <= pass_n_inv;
    end
  end

  assign pass_ready = (state_reg == ST_IDLE) && !flush;
  assign desc_slot = slot_reg;
  assign desc_inverse = inverse_reg;
  assign desc_logn = logn_reg;
  assign desc_p = p_reg;
  assign desc_mu = mu_reg;
  assign seed_valid = full_reg;
  assign seed_stage = full_stage_reg;
  assign busy = (state_reg != ST_IDLE) || !retired;

endmodule
