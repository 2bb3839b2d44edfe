// Pass expander. It walks the microprogram, keeping the loop counters, and
// turns every pass template into a pass record for the queues. A pass goes
// through three registered stages: capture of the template and the loop
// counters, decode into slots, prime entry and limb references, and address
// generation. Control words take one cycle each and never wait.
module sm_seq_expand #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40,
    parameter ROTATION = 0
) (
    input clk,
    input rst_n,
    input start,
    input halt,

    // latched command and parameter set
    input                  is_mul,
    input [           4:0] logn,
    input [           3:0] prm_l,
    input [           3:0] prm_k,
    input [           3:0] prm_dnum,
    input [           3:0] prm_alpha,
    input [           3:0] digit_small,
    input [           3:0] digit_extra,
    input [           4:0] q_first,
    input [           4:0] b_first,
    input [           4:0] p_first,
    input [           7:0] reg_ten,
    input [           7:0] reg_z,
    input [           7:0] reg_cp,
    input [           7:0] reg_ext,
    input [           7:0] reg_accp,
    input [           7:0] reg_conv,
    input [AXI_ADDR_W-1:0] addr_a,
    input [AXI_ADDR_W-1:0] addr_b,
    input [AXI_ADDR_W-1:0] addr_key,
    input [AXI_ADDR_W-1:0] addr_out,
    input [AXI_ADDR_W-1:0] addr_ws,

    // pass record
    output                  pr_valid,
    input                   pr_ready,
    output [           2:0] pr_unit,
    output [           3:0] pr_slot,
    output                  pr_inverse,
    output [           4:0] pr_entry,
    output [           1:0] pr_mac_op,
    output [          31:0] pr_mac_slots,
    output [           1:0] pr_mac_ndig,
    output                  pr_mac_acc_in,
    output [           9:0] pr_rd_mask,
    output [           9:0] pr_wr_mask,
    output [           2:0] pr_col_kind,
    output [           2:0] pr_col_digit,
    output [AXI_ADDR_W-1:0] pr_addr0,
    output [AXI_ADDR_W-1:0] pr_addr1,
    output                  pr_ws0,
    output [           7:0] pr_lo0,
    output [           7:0] pr_hi0,
    output                  pr_ws1,
    output [           7:0] pr_lo1,
    output [           7:0] pr_hi1,
    output                  ended
);

  // The shared definitions carry constants and helpers this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  `include "seq/sm_seq_uop.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = AXI_ADDR_W;
  localparam IDX_W = 5;

  // program counter and loop counters
  reg  [ PC_W-1:0] pc_reg;
  reg  [IDX_W-1:0] index_reg;
  reg  [      1:0] chunk_reg;
  reg              digit_reg;
  reg  [      2:0] poly_reg;
  reg  [      5:0] digit_end_reg;

  wire [UOP_W-1:0] uop;

  sm_seq_rom #(
      .ROTATION(ROTATION)
  ) u_rom (
      .pc (pc_reg),
      .uop(uop)
  );

  wire [ CTL_W-1:0] u_ctl = uop[U_CTL+:CTL_W];
  wire [COND_W-1:0] u_cond = uop[U_COND+:COND_W];
  wire [TMPL_W-1:0] u_tmpl = uop[U_TMPL+:TMPL_W];
  wire [       1:0] u_arg = uop[U_ARG+:2];
  wire [ VAR_W-1:0] u_var = uop[U_VAR+:VAR_W];
  wire [ BND_W-1:0] u_bnd = uop[U_BND+:BND_W];
  wire [  PC_W-1:0] u_tgt = uop[U_TGT+:PC_W];

  // derived loop limits
  wire [       5:0] span_tensor = {2'b00, prm_l} + {2'b00, prm_k};
  wire [       5:0] span_key = {2'b00, prm_l} + {2'b00, prm_alpha};
  wire [       2:0] chunks = prm_dnum[3:1] + {2'b00, prm_dnum[0]};
  wire [       4:0] chunk_first = {2'b00, chunk_reg, 1'b1};
  wire [       1:0] chunk_digits = (chunk_first < {1'b0, prm_dnum}) ? 2'd2 : 2'd1;
  wire [       5:0] index_ext = {1'b0, index_reg};
  wire [       5:0] index_inc = index_ext + 6'd1;
  wire [       5:0] index_dec = index_ext - 6'd1;

  // key operands loaded ahead: the quad of the next index after its last
  // KEYIP, and the key limbs of the first index before SCALE c2
  wire              first_chunk = chunk_reg == 2'd0;
  wire              first_index = index_reg == {IDX_W{1'b0}};
  wire              prefetched = first_chunk && !first_index && (!digit_reg || (u_arg == 2'd0));
  wire              hoisted = first_chunk && first_index && (u_arg != 2'd0);

  // rotation: the limb after the current MODUP digit, and the size of the next digit
  wire [       5:0] poly_step = {3'd0, poly_reg} + 6'd1;
  wire [       5:0] next_size = {2'b00, digit_small} + {5'd0, poly_step < {2'b00, digit_extra}};
  wire              digit_end = index_inc == digit_end_reg;

  reg               cond_true;
  always @(*) begin
    case (u_cond)
      CD_TRUE:  cond_true = 1'b1;
      CD_MUL:   cond_true = is_mul;
      CD_TLEAD: cond_true = index_ext < span_tensor;
      CD_LAG:   cond_true = index_reg != {IDX_W{1'b0}};
      CD_KLEAD: cond_true = index_ext < span_key;
      CD_LAGP:  cond_true = index_dec < {2'b00, prm_alpha};
      CD_LASTP: cond_true = index_ext == {2'b00, prm_alpha};
      CD_NEXTK: cond_true = index_inc < span_key;
      CD_DNUM2: cond_true = prm_dnum > 4'd1;
      CD_KLOAD: cond_true = !(prefetched || hoisted);
      CD_KNTT:  cond_true = !hoisted;
      default:  cond_true = 1'b0;
    endcase
    if ((ROTATION != 0) && (u_cond == CD_DIGEND)) begin
      cond_true = digit_end;
    end
  end

  reg [5:0] loop_count;
  reg [5:0] loop_bound;
  always @(*) begin
    case (u_var)
      V_INDEX: loop_count = index_ext;
      V_CHUNK: loop_count = {4'd0, chunk_reg};
      V_DIGIT: loop_count = {5'd0, digit_reg};
      default: loop_count = {3'd0, poly_reg};
    endcase
    case (u_bnd)
      B_TENSOR: loop_bound = span_tensor + 6'd1;
      B_KEY:    loop_bound = span_key + 6'd1;
      B_DNUM:   loop_bound = {2'b00, prm_dnum};
      B_CHUNKS: loop_bound = {3'd0, chunks};
      default:  loop_bound = {4'd0, chunk_digits};
    endcase
    if ((ROTATION != 0) && (u_bnd == B_QL)) begin
      loop_bound = {2'b00, prm_l};
    end
  end
  wire [5:0] loop_step = loop_count + 6'd1;
  wire       loop_again = loop_step < loop_bound;

  // pipeline handshakes
  reg        cap_valid_reg;
  reg        dec_valid_reg;
  reg        gen_valid_reg;
  wire       gen_free = !gen_valid_reg || pr_ready;
  wire       dec_free = !dec_valid_reg || gen_free;
  wire       cap_free = !cap_valid_reg || dec_free;

  wire       is_pass = (u_ctl == CTL_PASS);
  wire       is_end = (u_ctl == CTL_END);
  wire       issue = !halt && is_pass && cond_true && cap_free;
  wire       step = !halt && !is_end && (!is_pass || !cond_true || cap_free);

  // sequencing
  always @(posedge clk) begin
    if (!rst_n || start) begin
      pc_reg    <= {PC_W{1'b0}};
      index_reg <= {IDX_W{1'b0}};
      chunk_reg <= 2'd0;
      digit_reg <= 1'b0;
      poly_reg  <= 3'd0;
    end else if (step) begin
      pc_reg <= pc_reg + 1'b1;
      case (u_ctl)
        CTL_SKIP: begin
          if (!cond_true) begin
            pc_reg <= u_tgt;
          end
        end
        CTL_LOOP: begin
          case (u_var)
            V_INDEX: index_reg <= {IDX_W{1'b0}};
            V_CHUNK: chunk_reg <= 2'd0;
            V_DIGIT: digit_reg <= 1'b0;
            default: poly_reg <= 3'd0;
          endcase
        end
        CTL_NEXT: begin
          case (u_var)
            V_INDEX: index_reg <= loop_step[IDX_W-1:0];
            V_CHUNK: chunk_reg <= loop_step[1:0];
            V_DIGIT: digit_reg <= loop_step[0];
            default: poly_reg <= loop_step[2:0];
          endcase
          if (loop_again) begin
            pc_reg <= u_tgt;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      digit_end_reg <= 6'd0;
    end else if (step && (u_var == V_POLY)) begin
      if (u_ctl == CTL_LOOP) begin
        digit_end_reg <= {2'b00, prm_alpha};
      end else if (u_ctl == CTL_NEXT) begin
        digit_end_reg <= digit_end_reg + next_size;
      end
    end
  end

  // stage 1: template and counters
  reg [TMPL_W-1:0] cap_tmpl_reg;
  reg [       1:0] cap_arg_reg;
  reg [ IDX_W-1:0] cap_index_reg;
  reg [       1:0] cap_chunk_reg;
  reg              cap_digit_reg;
  reg [       2:0] cap_poly_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      cap_valid_reg <= 1'b0;
    end else if (!halt) begin
      if (issue) begin
        cap_valid_reg <= 1'b1;
      end else if (dec_free) begin
        cap_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      cap_tmpl_reg  <= u_tmpl;
      cap_arg_reg   <= u_arg;
      cap_index_reg <= index_reg;
      cap_chunk_reg <= chunk_reg;
      cap_digit_reg <= digit_reg;
      cap_poly_reg  <= poly_reg;
    end
  end

  // stage 2: decode
  wire [UNIT_W-1:0] d_unit;
  wire [3:0] d_slot;
  wire d_inverse;
  wire [4:0] d_entry;
  wire [1:0] d_mac_op;
  wire [31:0] d_mac_slots;
  wire [1:0] d_mac_ndig;
  wire d_mac_acc_in;
  wire [9:0] d_rd_mask;
  wire [9:0] d_wr_mask;
  wire [2:0] d_col_kind;
  wire [2:0] d_col_digit;
  wire [BASE_W-1:0] d_base0;
  wire [7:0] d_limb0;
  wire [7:0] d_count0;
  wire [BASE_W-1:0] d_base1;
  wire [7:0] d_limb1;
  wire [7:0] d_count1;

  sm_seq_decode #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .ROTATION   (ROTATION)
  ) u_decode (
      .is_mul      (is_mul),
      .prm_l       (prm_l),
      .prm_k       (prm_k),
      .prm_dnum    (prm_dnum),
      .prm_alpha   (prm_alpha),
      .digit_small (digit_small),
      .digit_extra (digit_extra),
      .q_first     (q_first),
      .b_first     (b_first),
      .p_first     (p_first),
      .reg_ten     (reg_ten),
      .reg_z       (reg_z),
      .reg_cp      (reg_cp),
      .reg_ext     (reg_ext),
      .reg_accp    (reg_accp),
      .reg_conv    (reg_conv),
      .cap_tmpl    (cap_tmpl_reg),
      .cap_arg     (cap_arg_reg),
      .cap_index   (cap_index_reg),
      .cap_chunk   (cap_chunk_reg),
      .cap_digit   (cap_digit_reg),
      .cap_poly    (cap_poly_reg),
      .d_unit      (d_unit),
      .d_slot      (d_slot),
      .d_inverse   (d_inverse),
      .d_entry     (d_entry),
      .d_mac_op    (d_mac_op),
      .d_mac_slots (d_mac_slots),
      .d_mac_ndig  (d_mac_ndig),
      .d_mac_acc_in(d_mac_acc_in),
      .d_rd_mask   (d_rd_mask),
      .d_wr_mask   (d_wr_mask),
      .d_col_kind  (d_col_kind),
      .d_col_digit (d_col_digit),
      .d_base0     (d_base0),
      .d_limb0     (d_limb0),
      .d_count0    (d_count0),
      .d_base1     (d_base1),
      .d_limb1     (d_limb1),
      .d_count1    (d_count1)
  );

  reg  [UNIT_W-1:0] dec_unit_reg;
  reg  [       3:0] dec_slot_reg;
  reg               dec_inverse_reg;
  reg  [       4:0] dec_entry_reg;
  reg  [       1:0] dec_mac_op_reg;
  reg  [      31:0] dec_mac_slots_reg;
  reg  [       1:0] dec_mac_ndig_reg;
  reg               dec_mac_acc_in_reg;
  reg  [       9:0] dec_rd_mask_reg;
  reg  [       9:0] dec_wr_mask_reg;
  reg  [       2:0] dec_col_kind_reg;
  reg  [       2:0] dec_col_digit_reg;
  reg  [BASE_W-1:0] dec_base0_reg;
  reg  [       7:0] dec_limb0_reg;
  reg  [       7:0] dec_count0_reg;
  reg  [BASE_W-1:0] dec_base1_reg;
  reg  [       7:0] dec_limb1_reg;
  reg  [       7:0] dec_count1_reg;

  wire              dec_load = cap_valid_reg && dec_free && !halt;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      dec_valid_reg <= 1'b0;
    end else if (!halt) begin
      if (dec_load) begin
        dec_valid_reg <= 1'b1;
      end else if (gen_free) begin
        dec_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dec_load) begin
      dec_unit_reg       <= d_unit;
      dec_slot_reg       <= d_slot;
      dec_inverse_reg    <= d_inverse;
      dec_entry_reg      <= d_entry;
      dec_mac_op_reg     <= d_mac_op;
      dec_mac_slots_reg  <= d_mac_slots;
      dec_mac_ndig_reg   <= d_mac_ndig;
      dec_mac_acc_in_reg <= d_mac_acc_in;
      dec_rd_mask_reg    <= d_rd_mask & ~d_wr_mask;
      dec_wr_mask_reg    <= d_wr_mask;
      dec_col_kind_reg   <= d_col_kind;
      dec_col_digit_reg  <= d_col_digit;
      dec_base0_reg      <= d_base0;
      dec_limb0_reg      <= d_limb0;
      dec_count0_reg     <= d_count0;
      dec_base1_reg      <= d_base1;
      dec_limb1_reg      <= d_limb1;
      dec_count1_reg     <= d_count1;
    end
  end

  // stage 3: addresses
  function [AW-1:0] f_base;
    input [BASE_W-1:0] sel;
    begin
      case (sel)
        BASE_A:   f_base = addr_a;
        BASE_B:   f_base = addr_b;
        BASE_KEY: f_base = addr_key;
        BASE_OUT: f_base = addr_out;
        default:  f_base = addr_ws;
      endcase
    end
  endfunction

  // limb offset: logn is between LOGN_MIN and LOGN_MAX once the set is checked
  function [AW-1:0] f_offset;
    input [7:0] limb;
    reg [AW-1:0] wide;
    begin
      wide = {{(AW - LIMB_W) {1'b0}}, limb} << (LOGN_MIN + 2);
      case (logn)
        5'd12:   f_offset = wide;
        5'd13:   f_offset = {wide[AW-2:0], 1'b0};
        default: f_offset = {wide[AW-3:0], 2'b00};
      endcase
    end
  endfunction

  reg  [UNIT_W-1:0] gen_unit_reg;
  reg  [       3:0] gen_slot_reg;
  reg               gen_inverse_reg;
  reg  [       4:0] gen_entry_reg;
  reg  [       1:0] gen_mac_op_reg;
  reg  [      31:0] gen_mac_slots_reg;
  reg  [       1:0] gen_mac_ndig_reg;
  reg               gen_mac_acc_in_reg;
  reg  [       9:0] gen_rd_mask_reg;
  reg  [       9:0] gen_wr_mask_reg;
  reg  [       2:0] gen_col_kind_reg;
  reg  [       2:0] gen_col_digit_reg;
  reg  [    AW-1:0] gen_addr0_reg;
  reg  [    AW-1:0] gen_addr1_reg;
  reg               gen_ws0_reg;
  reg  [       7:0] gen_lo0_reg;
  reg  [       7:0] gen_hi0_reg;
  reg               gen_ws1_reg;
  reg  [       7:0] gen_lo1_reg;
  reg  [       7:0] gen_hi1_reg;

  wire              gen_load = dec_valid_reg && gen_free && !halt;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      gen_valid_reg <= 1'b0;
    end else if (!halt) begin
      if (gen_load) begin
        gen_valid_reg <= 1'b1;
      end else if (pr_ready) begin
        gen_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (gen_load) begin
      gen_unit_reg       <= dec_unit_reg;
      gen_slot_reg       <= dec_slot_reg;
      gen_inverse_reg    <= dec_inverse_reg;
      gen_entry_reg      <= dec_entry_reg;
      gen_mac_op_reg     <= dec_mac_op_reg;
      gen_mac_slots_reg  <= dec_mac_slots_reg;
      gen_mac_ndig_reg   <= dec_mac_ndig_reg;
      gen_mac_acc_in_reg <= dec_mac_acc_in_reg;
      gen_rd_mask_reg    <= dec_rd_mask_reg;
      gen_wr_mask_reg    <= dec_wr_mask_reg;
      gen_col_kind_reg   <= dec_col_kind_reg;
      gen_col_digit_reg  <= dec_col_digit_reg;
      gen_addr0_reg      <= f_base(dec_base0_reg) + f_offset(dec_limb0_reg);
      gen_addr1_reg      <= f_base(dec_base1_reg) + f_offset(dec_limb1_reg);
      gen_ws0_reg        <= dec_base0_reg == BASE_WS;
      gen_lo0_reg        <= dec_limb0_reg;
      gen_hi0_reg        <= dec_limb0_reg + dec_count0_reg;
      gen_ws1_reg        <= dec_base1_reg == BASE_WS;
      gen_lo1_reg        <= dec_limb1_reg;
      gen_hi1_reg        <= dec_limb1_reg + dec_count1_reg;
    end
  end

  assign pr_valid      = gen_valid_reg && !halt;
  assign pr_unit       = gen_unit_reg;
  assign pr_slot       = gen_slot_reg;
  assign pr_inverse    = gen_inverse_reg;
  assign pr_entry      = gen_entry_reg;
  assign pr_mac_op     = gen_mac_op_reg;
  assign pr_mac_slots  = gen_mac_slots_reg;
  assign pr_mac_ndig   = gen_mac_ndig_reg;
  assign pr_mac_acc_in = gen_mac_acc_in_reg;
  assign pr_rd_mask    = gen_rd_mask_reg;
  assign pr_wr_mask    = gen_wr_mask_reg;
  assign pr_col_kind   = gen_col_kind_reg;
  assign pr_col_digit  = gen_col_digit_reg;
  assign pr_addr0      = gen_addr0_reg;
  assign pr_addr1      = gen_addr1_reg;
  assign pr_ws0        = gen_ws0_reg;
  assign pr_lo0        = gen_lo0_reg;
  assign pr_hi0        = gen_hi0_reg;
  assign pr_ws1        = gen_ws1_reg;
  assign pr_lo1        = gen_lo1_reg;
  assign pr_hi1        = gen_hi1_reg;
  assign ended         = is_end && !cap_valid_reg && !dec_valid_reg && !gen_valid_reg;

endmodule
