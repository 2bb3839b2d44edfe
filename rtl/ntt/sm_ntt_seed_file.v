// Register file and seed registers of the NTT seed engine. Products are
// written back by destination, into the table and scratch registers or into
// the seeds handed to the twiddle generator. The second stage of a fused
// transfer has its own bases, high step and factor.
module sm_ntt_seed_file #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // kept with the common unit parameter list that sm_defs.vh expects
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input clk,

    // operand reads
    input  [ 4:0] read_a,
    input  [ 4:0] read_b,
    input  [31:0] root,
    input  [31:0] n_inv,
    output [31:0] read_a_value,
    output [31:0] read_b_value,

    // write back
    input        wb_valid,
    input [ 5:0] wb_dst,
    input        wb_half,
    input [31:0] wb_value,

    // seeds
    output [BUTTERFLIES*32-1:0] seed_base,
    output [BUTTERFLIES*32-1:0] seed_base_second,
    output [              31:0] seed_step_odd,
    output [              31:0] seed_step_high,
    output [              31:0] seed_step_high_second,
    output [              31:0] seed_factor,
    output [              31:0] seed_factor_second,
    output [              31:0] seed_const,
    output [              31:0] seed_scale
);

  // the shared definitions are included whole, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  `include "ntt/sm_ntt_seed.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  reg [31:0] file_reg             [       0:REGS-1];
  reg [31:0] base_reg             [0:BUTTERFLIES-1];
  reg [31:0] base_second_reg      [0:BUTTERFLIES-1];
  reg [31:0] step_odd_reg;
  reg [31:0] step_high_reg;
  reg [31:0] step_high_second_reg;
  reg [31:0] factor_reg;
  reg [31:0] factor_second_reg;
  reg [31:0] const_reg;
  reg [31:0] scale_reg;

  // operand read
  function [31:0] read_source;
    input [REG_W-1:0] index;
    input [31:0] root_value;
    input [31:0] n_inv_value;
    input [REGS*32-1:0] file;
    begin
      case (index)
        R_ROOT:  read_source = root_value;
        R_NINV:  read_source = n_inv_value;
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

  assign read_a_value = read_source(read_a, root, n_inv, file_flat);
  assign read_b_value = read_source(read_b, root, n_inv, file_flat);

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

  assign seed_step_odd = step_odd_reg;
  assign seed_step_high = step_high_reg;
  assign seed_step_high_second = step_high_second_reg;
  assign seed_factor = factor_reg;
  assign seed_factor_second = factor_second_reg;
  assign seed_const = const_reg;
  assign seed_scale = scale_reg;

endmodule
