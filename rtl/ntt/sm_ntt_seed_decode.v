// Operation decode of the NTT seed engine. In the table phase slot i squares
// T[i-1] into T[i], with T[0] the root. In the stage program each slot names
// the two register file sources and the destination of one product, and a
// slot the stage geometry does not need is skipped.
module sm_ntt_seed_decode #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // kept with the common unit parameter list that sm_defs.vh expects
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input [4:0] logn,
    input       inverse,
    input [3:0] stage,
    input       second,
    input       table_phase,
    input [4:0] pc,

    output       last,
    output       fused,
    output       at_end,
    output       op_valid,
    output [4:0] op_a,
    output [4:0] op_b,
    output [5:0] op_dst
);

  // the shared definitions are included whole, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  `include "ntt/sm_ntt_seed.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // geometry of the stage being prepared
  wire              g_fused;
  wire [       1:0] g_tcode_second;
  wire              g_pair;
  wire [       1:0] g_tcode;
  wire              g_const;
  wire              g_scale;
  wire              g_gs;
  wire              g_l1pair;
  wire              g_l4e0;
  wire [       3:0] g_shift;
  wire [       3:0] g_pair_bit;
  wire [       3:0] g_group_bit;
  wire [WIDX_W-1:0] g_inner_mask;
  wire [       3:0] g_rev_shift;
  wire [  WIDX_W:0] g_cycle_last;
  wire [       3:0] g_run_log;
  wire [WIDX_W-1:0] g_gate_mask;
  wire [       3:0] g_a_index;
  wire [       3:0] g_r_index;
  wire [       3:0] g_half_index;
  wire [       3:0] g_quarter_index;
  wire              g_rd_alt;
  wire              g_rd_lead3;
  wire              g_lat12;
  wire              g_lat15;

  sm_ntt_geom #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_geom (
      .logn         (logn),
      .inverse      (inverse),
      .stage        (stage),
      .second       (second),
      .last         (last),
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
  reg             valid_value;
  reg [REG_W-1:0] a_value;
  reg [REG_W-1:0] b_value;
  reg [DST_W-1:0] dst_value;
  reg [ PC_W-1:0] base_index;
  reg [      1:0] base_lane;
  reg [      1:0] base_q;
  always @* begin
    valid_value = 1'b0;
    a_value = R_ONE;
    b_value = R_ONE;
    dst_value = D_SCALE;
    base_index = pc - OP_BASE;
    base_lane = base_index[3:2];
    base_q = base_index[1:0];
    if (table_phase) begin
      valid_value = (pc < {1'b0, logn[3:0]});
      dst_value   = {1'b0, pc};
      if (pc == {PC_W{1'b0}}) begin
        a_value = R_ROOT;
      end else begin
        a_value = pc - 1'b1;
        b_value = pc - 1'b1;
      end
    end else begin
      case (pc)
        OP_SQ2: begin
          valid_value = inword || (generated && g_run_log <= 4'd1);
          a_value = r_src;
          b_value = r_src;
          dst_value = {1'b0, R_SQ2};
        end
        OP_LANE1: begin
          valid_value = inword && NTT_LANES > 1;
          a_value = a_src;
          b_value = r_src;
          dst_value = {1'b0, R_LANE1};
        end
        OP_OMEGA3: begin
          valid_value = inword && g_tcode == 2'd2;
          a_value = quarter_src;
          b_value = half_src;
          dst_value = {1'b0, R_OMEGA3};
        end
        OP_SQ4: begin
          valid_value = inword || (generated && run1);
          a_value = R_SQ2;
          b_value = R_SQ2;
          dst_value = {1'b0, R_SQ4};
        end
        OP_SQ3: begin
          valid_value = inword && NTT_LANES == 4;
          a_value = R_SQ2;
          b_value = r_src;
          dst_value = {1'b0, R_SQ3};
        end
        OP_LANE2: begin
          valid_value = inword && NTT_LANES == 4;
          a_value = a_src;
          b_value = R_SQ2;
          dst_value = {1'b0, R_LANE2};
        end
        OP_SQ8: begin
          valid_value = inword && NTT_LANES > 1;
          a_value = R_SQ4;
          b_value = R_SQ4;
          dst_value = {1'b0, R_SQ8};
        end
        OP_LANE3: begin
          valid_value = inword && NTT_LANES == 4;
          a_value = a_src;
          b_value = R_SQ3;
          dst_value = {1'b0, R_LANE3};
        end
        OP_SQ16: begin
          valid_value = inword && NTT_LANES == 4;
          a_value = R_SQ8;
          b_value = R_SQ8;
          dst_value = {1'b0, R_SQ16};
        end
        // a fused chain advances once per two cycles and keeps its odd
        // slots unscaled in the first warm-up round
        OP_STEP_ODD: begin
          valid_value = generated && !second;
          a_value = (run1 && !g_fused) ? rho_src : R_ONE;
          dst_value = D_STEP_ODD;
        end
        OP_STEP_HIGH: begin
          valid_value = generated;
          a_value = g_fused ? rho_src : run1 ? rho2_src : run2 ? r_src : R_ONE;
          dst_value = D_STEP_HIGH;
        end
        OP_FACTOR: begin
          valid_value = generated;
          a_value = g_fused ? rho2_src : run1 ? rho4_src : run2 ? R_SQ2 : r_src;
          dst_value = D_FACTOR;
        end
        OP_CONST: begin
          valid_value = g_const;
          a_value = a_src;
          b_value = g_scale ? R_NINV : R_ONE;
          dst_value = D_CONST;
        end
        OP_SCALE: begin
          valid_value = g_scale;
          a_value = R_NINV;
          dst_value = D_SCALE;
        end
        default: begin
          valid_value = generated && (base_index < UNITS);
          dst_value   = D_BASE + {1'b0, base_index};
          if (g_pair) begin
            a_value = a_src;
            b_value = (g_l4e0 && base_index[3]) ? half_src : R_ONE;
          end else begin
            case (base_lane)
              2'd1: a_value = R_LANE1;
              2'd2: a_value = R_LANE2;
              2'd3: a_value = R_LANE3;
              default: a_value = a_src;
            endcase
            case (g_tcode)
              2'd1: b_value = base_q[1] ? half_src : R_ONE;
              2'd2: begin
                case (base_q)
                  2'd1: b_value = half_src;
                  2'd2: b_value = quarter_src;
                  2'd3: b_value = R_OMEGA3;
                  default: b_value = R_ONE;
                endcase
              end
              default: b_value = R_ONE;
            endcase
          end
        end
      endcase
    end
  end

  // a constant-twiddle stage ends after its first two slots
  wire program_end = g_const ? (pc == OP_SQ2) : (pc == OP_END);

  assign fused = g_fused;
  assign at_end = table_phase ? (pc == {1'b0, logn[3:0]}) : program_end;
  assign op_valid = valid_value;
  assign op_a = a_value;
  assign op_b = b_value;
  assign op_dst = dst_value;

endmodule
