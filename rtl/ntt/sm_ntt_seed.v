// Seed engine of the twiddle generator. When a pass is accepted it squares
// the root into the table T[i] = root^(2^i), then computes, one stage ahead
// of the butterflies, the per-butterfly chain bases and the chain factors of
// the next stage with a single Barrett multiplier. A small scoreboard holds
// an operation back until its operands have been written. A fused transfer
// runs the stage program twice, once per stage, into two banks.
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
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // register file
  localparam REG_W = 5;
  localparam REGS = 23;
  localparam [REG_W-1:0] R_SQ2 = 5'd14;
  localparam [REG_W-1:0] R_SQ3 = 5'd15;
  localparam [REG_W-1:0] R_SQ4 = 5'd16;
  localparam [REG_W-1:0] R_SQ8 = 5'd17;
  localparam [REG_W-1:0] R_SQ16 = 5'd18;
  localparam [REG_W-1:0] R_LANE1 = 5'd19;
  localparam [REG_W-1:0] R_LANE2 = 5'd20;
  localparam [REG_W-1:0] R_LANE3 = 5'd21;
  localparam [REG_W-1:0] R_OMEGA3 = 5'd22;
  localparam [REG_W-1:0] R_ROOT = 5'd29;
  localparam [REG_W-1:0] R_NINV = 5'd30;
  localparam [REG_W-1:0] R_ONE = 5'd31;

  // destinations above the register file
  localparam DST_W = 6;
  localparam [DST_W-1:0] D_BASE = 6'd32;
  localparam [DST_W-1:0] D_STEP_ODD = 6'd48;
  localparam [DST_W-1:0] D_STEP_HIGH = 6'd49;
  localparam [DST_W-1:0] D_FACTOR = 6'd50;
  localparam [DST_W-1:0] D_CONST = 6'd51;
  localparam [DST_W-1:0] D_SCALE = 6'd52;

  // stage program slots
  localparam PC_W = 5;
  // the constant-twiddle stages need the first two slots only
  localparam [PC_W-1:0] OP_CONST = 5'd0;
  localparam [PC_W-1:0] OP_SCALE = 5'd1;
  localparam [PC_W-1:0] OP_SQ2 = 5'd2;
  localparam [PC_W-1:0] OP_LANE1 = 5'd3;
  localparam [PC_W-1:0] OP_OMEGA3 = 5'd4;
  localparam [PC_W-1:0] OP_SQ4 = 5'd5;
  localparam [PC_W-1:0] OP_SQ3 = 5'd6;
  localparam [PC_W-1:0] OP_LANE2 = 5'd7;
  localparam [PC_W-1:0] OP_SQ8 = 5'd8;
  localparam [PC_W-1:0] OP_LANE3 = 5'd9;
  localparam [PC_W-1:0] OP_SQ16 = 5'd10;
  localparam [PC_W-1:0] OP_STEP_ODD = 5'd11;
  localparam [PC_W-1:0] OP_STEP_HIGH = 5'd12;
  localparam [PC_W-1:0] OP_FACTOR = 5'd13;
  localparam [PC_W-1:0] OP_BASE = 5'd14;
  localparam [PC_W-1:0] UNITS = BUTTERFLIES[PC_W-1:0];
  localparam [PC_W-1:0] OP_END = OP_BASE + UNITS;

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

  reg  [       31:0] file_reg             [       0:REGS-1];
  reg  [       31:0] base_reg             [0:BUTTERFLIES-1];
  reg  [       31:0] base_second_reg      [0:BUTTERFLIES-1];
  reg  [       31:0] step_odd_reg;
  reg  [       31:0] step_high_reg;
  reg  [       31:0] step_high_second_reg;
  reg  [       31:0] factor_reg;
  reg  [       31:0] factor_second_reg;
  reg  [       31:0] const_reg;
  reg  [       31:0] scale_reg;

  // geometry of the stage being prepared
  wire               g_last;
  wire               g_fused;
  wire [        1:0] g_tcode_second;
  wire               g_pair;
  wire [        1:0] g_tcode;
  wire               g_const;
  wire               g_scale;
  wire               g_gs;
  wire               g_l1pair;
  wire               g_l4e0;
  wire [        3:0] g_shift;
  wire [        3:0] g_pair_bit;
  wire [        3:0] g_group_bit;
  wire [ WIDX_W-1:0] g_inner_mask;
  wire [        3:0] g_rev_shift;
  wire [   WIDX_W:0] g_cycle_last;
  wire [        3:0] g_run_log;
  wire [ WIDX_W-1:0] g_gate_mask;
  wire [        3:0] g_a_index;
  wire [        3:0] g_r_index;
  wire [        3:0] g_half_index;
  wire [        3:0] g_quarter_index;
  wire               g_rd_alt;
  wire               g_rd_lead3;
  wire               g_lat12;
  wire               g_lat15;

  sm_ntt_geom #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_geom (
      .logn         (logn_reg),
      .inverse      (inverse_reg),
      .stage        (stage_reg),
      .second       (half_reg),
      .last         (g_last),
      .fused        (g_fused),
      .tcode_second (g_tcode_second),
      .pair         (g_pair),
      .tcode        (g_tcode),
      .const_twiddle(g_const),
      .scale        (g_scale),
      .gs           (g_gs),
      .l1pair       (g_l1pair),
      .l4e0         (g_l4e0),
      .shift        (g_shift),
      .pair_bit     (g_pair_bit),
      .group_bit    (g_group_bit),
      .inner_mask   (g_inner_mask),
      .rev_shift    (g_rev_shift),
      .cycle_last   (g_cycle_last),
      .run_log      (g_run_log),
      .gate_mask    (g_gate_mask),
      .a_index      (g_a_index),
      .r_index      (g_r_index),
      .half_index   (g_half_index),
      .quarter_index(g_quarter_index),
      .rd_alt       (g_rd_alt),
      .rd_lead3     (g_rd_lead3),
      .lat12        (g_lat12),
      .lat15        (g_lat15)
  );

  // the decoder is shared with the controller, which uses the rest
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_geometry = &{1'b0, g_gs, g_l1pair, g_shift, g_pair_bit, g_group_bit, g_inner_mask,
                           g_rev_shift, g_cycle_last, g_gate_mask, g_rd_alt, g_rd_lead3, g_lat12,
                           g_lat15, g_tcode_second};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [REG_W-1:0] a_src = {1'b0, g_a_index};
  wire [REG_W-1:0] r_src = {1'b0, g_r_index};
  wire [REG_W-1:0] half_src = {1'b0, g_half_index};
  wire [REG_W-1:0] quarter_src = {1'b0, g_quarter_index};
  wire generated = !g_const;
  wire inword = generated && !g_pair;
  wire run1 = (g_run_log == 4'd0);
  wire run2 = (g_run_log == 4'd1);

  // chain ratio per read cycle and its powers: r^L in-word, r in pair stages
  reg [REG_W-1:0] rho_src;
  reg [REG_W-1:0] rho2_src;
  reg [REG_W-1:0] rho4_src;
  always @* begin
    rho_src  = r_src;
    rho2_src = R_SQ2;
    rho4_src = R_SQ4;
    if (inword && NTT_LANES == 2) begin
      rho_src  = R_SQ2;
      rho2_src = R_SQ4;
      rho4_src = R_SQ8;
    end
    if (inword && NTT_LANES == 4) begin
      rho_src  = R_SQ4;
      rho2_src = R_SQ8;
      rho4_src = R_SQ16;
    end
  end

  // operation at pc
  reg             op_valid;
  reg [REG_W-1:0] op_a;
  reg [REG_W-1:0] op_b;
  reg [DST_W-1:0] op_dst;
  reg [ PC_W-1:0] base_index;
  reg [      1:0] base_lane;
  reg [      1:0] base_q;
  always @* begin
    op_valid = 1'b0;
    op_a = R_ONE;
    op_b = R_ONE;
    op_dst = D_SCALE;
    base_index = pc_reg - OP_BASE;
    base_lane = base_index[3:2];
    base_q = base_index[1:0];
    if (state_reg == ST_TABLE) begin
      op_valid = (pc_reg < {1'b0, logn_reg[3:0]});
      op_dst   = {1'b0, pc_reg};
      if (pc_reg == {PC_W{1'b0}}) begin
        op_a = R_ROOT;
      end else begin
        op_a = pc_reg - 1'b1;
        op_b = pc_reg - 1'b1;
      end
    end else begin
      case (pc_reg)
        OP_SQ2: begin
          op_valid = inword || (generated && g_run_log <= 4'd1);
          op_a = r_src;
          op_b = r_src;
          op_dst = {1'b0, R_SQ2};
        end
        OP_LANE1: begin
          op_valid = inword && NTT_LANES > 1;
          op_a = a_src;
          op_b = r_src;
          op_dst = {1'b0, R_LANE1};
        end
        OP_OMEGA3: begin
          op_valid = inword && g_tcode == 2'd2;
          op_a = quarter_src;
          op_b = half_src;
          op_dst = {1'b0, R_OMEGA3};
        end
        OP_SQ4: begin
          op_valid = inword || (generated && run1);
          op_a = R_SQ2;
          op_b = R_SQ2;
          op_dst = {1'b0, R_SQ4};
        end
        OP_SQ3: begin
          op_valid = inword && NTT_LANES == 4;
          op_a = R_SQ2;
          op_b = r_src;
          op_dst = {1'b0, R_SQ3};
        end
        OP_LANE2: begin
          op_valid = inword && NTT_LANES == 4;
          op_a = a_src;
          op_b = R_SQ2;
          op_dst = {1'b0, R_LANE2};
        end
        OP_SQ8: begin
          op_valid = inword && NTT_LANES > 1;
          op_a = R_SQ4;
          op_b = R_SQ4;
          op_dst = {1'b0, R_SQ8};
        end
        OP_LANE3: begin
          op_valid = inword && NTT_LANES == 4;
          op_a = a_src;
          op_b = R_SQ3;
          op_dst = {1'b0, R_LANE3};
        end
        OP_SQ16: begin
          op_valid = inword && NTT_LANES == 4;
          op_a = R_SQ8;
          op_b = R_SQ8;
          op_dst = {1'b0, R_SQ16};
        end
        // a fused chain advances once per two cycles and keeps its odd
        // slots unscaled in the first warm-up round
        OP_STEP_ODD: begin
          op_valid = generated && !half_reg;
          op_a = (run1 && !g_fused) ? rho_src : R_ONE;
          op_dst = D_STEP_ODD;
        end
        OP_STEP_HIGH: begin
          op_valid = generated;
          op_a = g_fused ? rho_src : run1 ? rho2_src : run2 ? r_src : R_ONE;
          op_dst = D_STEP_HIGH;
        end
        OP_FACTOR: begin
          op_valid = generated;
          op_a = g_fused ? rho2_src : run1 ? rho4_src : run2 ? R_SQ2 : r_src;
          op_dst = D_FACTOR;
        end
        OP_CONST: begin
          op_valid = g_const;
          op_a = a_src;
          op_b = g_scale ? R_NINV : R_ONE;
          op_dst = D_CONST;
        end
        OP_SCALE: begin
          op_valid = g_scale;
          op_a = R_NINV;
          op_dst = D_SCALE;
        end
        default: begin
          op_valid = generated && (base_index < UNITS);
          op_dst   = D_BASE + {1'b0, base_index};
          if (g_pair) begin
            op_a = a_src;
            op_b = (g_l4e0 && base_index[3]) ? half_src : R_ONE;
          end else begin
            case (base_lane)
              2'd1: op_a = R_LANE1;
              2'd2: op_a = R_LANE2;
              2'd3: op_a = R_LANE3;
              default: op_a = a_src;
            endcase
            case (g_tcode)
              2'd1: op_b = base_q[1] ? half_src : R_ONE;
              2'd2: begin
                case (base_q)
                  2'd1: op_b = half_src;
                  2'd2: op_b = quarter_src;
                  2'd3: op_b = R_OMEGA3;
                  default: op_b = R_ONE;
                endcase
              end
              default: op_b = R_ONE;
            endcase
          end
        end
      endcase
    end
  end

  function [31:0] read_source;
    input [REG_W-1:0] index;
    input [31:0] root;
    input [31:0] n_inv;
    input [REGS*32-1:0] file;
    begin
      case (index)
        R_ROOT:  read_source = root;
        R_NINV:  read_source = n_inv;
        R_ONE:   read_source = 32'd1;
        default: read_source = (index < REGS) ? file[index*32+:32] : 32'd1;
      endcase
    end
  endfunction

  wire [REGS*32-1:0] file_flat;
  genvar file_index;
  generate
    for (file_index = 0; file_index < REGS; file_index = file_index + 1) begin : g_file
      assign file_flat[file_index*32+:32] = file_reg[file_index];
    end
  endgenerate

  function source_pending;
    input [REG_W-1:0] index;
    input [REGS-1:0] pending;
    begin
      source_pending = (index < REGS) ? pending[index] : 1'b0;
    end
  endfunction

  wire running = (state_reg == ST_TABLE) || (state_reg == ST_PROGRAM);
  wire program_end = g_const ? (pc_reg == OP_SQ2) : (pc_reg == OP_END);
  wire at_end = (state_reg == ST_TABLE) ? (pc_reg == {1'b0, logn_reg[3:0]}) : program_end;
  wire stalled = source_pending(op_a, pending_reg) || source_pending(op_b, pending_reg);
  wire issue = running && !at_end && op_valid && !stalled;
  wire advance = running && !at_end && (!op_valid || !stalled);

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
    operand_a_reg   <= read_source(op_a, root_reg, n_inv_reg, file_flat);
    operand_b_reg   <= read_source(op_b, root_reg, n_inv_reg, file_flat);
    issued_dst_reg  <= op_dst;
    issued_half_reg <= half_reg;
  end

  // multiplier
  wire [     31:0] wb_value;
  wire             wb_valid;
  wire [DST_W-1:0] wb_dst;
  wire             wb_half;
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

  // write back
  integer base_slot;
  always @(posedge clk) begin
    if (wb_valid) begin
      if (wb_dst < REGS) begin
        file_reg[wb_dst[REG_W-1:0]] <= wb_value;
      end
      for (base_slot = 0; base_slot < BUTTERFLIES; base_slot = base_slot + 1) begin
        if (wb_dst == D_BASE + base_slot[DST_W-1:0]) begin
          if (wb_half) begin
            base_second_reg[base_slot] <= wb_value;
          end else begin
            base_reg[base_slot] <= wb_value;
          end
        end
      end
      if (wb_dst == D_STEP_HIGH && wb_half) begin
        step_high_second_reg <= wb_value;
      end
      if (wb_dst == D_FACTOR && wb_half) begin
        factor_second_reg <= wb_value;
      end
      case (wb_dst)
        D_STEP_ODD: step_odd_reg <= wb_value;
        D_STEP_HIGH: if (!wb_half) step_high_reg <= wb_value;
        D_FACTOR: if (!wb_half) factor_reg <= wb_value;
        D_CONST: const_reg <= wb_value;
        D_SCALE: scale_reg <= wb_value;
        default: ;
      endcase
    end
  end

  genvar base_out;
  generate
    for (base_out = 0; base_out < BUTTERFLIES; base_out = base_out + 1) begin : g_base
      assign seed_base[base_out*32+:32] = base_reg[base_out];
      assign seed_base_second[base_out*32+:32] = base_second_reg[base_out];
    end
  endgenerate

  assign pass_ready = (state_reg == ST_IDLE) && !flush;
  assign desc_slot = slot_reg;
  assign desc_inverse = inverse_reg;
  assign desc_logn = logn_reg;
  assign desc_p = p_reg;
  assign desc_mu = mu_reg;
  assign seed_valid = full_reg;
  assign seed_stage = full_stage_reg;
  assign seed_step_odd = step_odd_reg;
  assign seed_step_high = step_high_reg;
  assign seed_step_high_second = step_high_second_reg;
  assign seed_factor = factor_reg;
  assign seed_factor_second = factor_second_reg;
  assign seed_const = const_reg;
  assign seed_scale = scale_reg;
  assign busy = (state_reg != ST_IDLE) || !retired;

endmodule
