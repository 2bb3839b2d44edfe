// Template decode of the pass expander. It turns a captured template with
// its loop counters into the unit, slots, prime entry and limb references of
// one pass, following the slot plan: the tensor operands of an index sit in
// slots 0-3 or 4-7 by index parity, the key-switching operands in the quad
// 0-3 plus an accumulator pair (4-5 or 6-7 by parity), and the finish
// operands in slots 8 and 9. The rotation build moves input limbs through
// sm_auto in slot pairs 6-7 and 8-9 by index parity.
module sm_seq_decode #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter ROTATION = 0
) (
    input       is_mul,
    input [3:0] prm_l,
    input [3:0] prm_k,
    input [3:0] prm_dnum,
    input [3:0] prm_alpha,
    input [3:0] digit_small,
    input [3:0] digit_extra,
    input [4:0] q_first,
    input [4:0] b_first,
    input [4:0] p_first,
    input [7:0] reg_ten,
    input [7:0] reg_z,
    input [7:0] reg_cp,
    input [7:0] reg_ext,
    input [7:0] reg_accp,
    input [7:0] reg_conv,

    // captured template and counters
    input [4:0] cap_tmpl,
    input [1:0] cap_arg,
    input [4:0] cap_index,
    input [1:0] cap_chunk,
    input       cap_digit,
    input [2:0] cap_poly,

    // decoded pass
    output reg [ 2:0] d_unit,
    output reg [ 3:0] d_slot,
    output reg        d_inverse,
    output reg [ 4:0] d_entry,
    output reg [ 1:0] d_mac_op,
    output reg [31:0] d_mac_slots,
    output reg [ 1:0] d_mac_ndig,
    output reg        d_mac_acc_in,
    output reg [ 9:0] d_rd_mask,
    output reg [ 9:0] d_wr_mask,
    output reg [ 2:0] d_col_kind,
    output reg [ 2:0] d_col_digit,
    output reg [ 2:0] d_base0,
    output reg [ 7:0] d_limb0,
    output reg [ 7:0] d_count0,
    output reg [ 2:0] d_base1,
    output reg [ 7:0] d_limb1,
    output reg [ 7:0] d_count1
);

  // The shared definitions carry constants and helpers this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  `include "seq/sm_seq_uop.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = 5;

  wire [5:0] span_tensor = {2'b00, prm_l} + {2'b00, prm_k};
  wire [5:0] span_key = {2'b00, prm_l} + {2'b00, prm_alpha};

  function automatic [7:0] f_mul;
    input [3:0] a;
    input [7:0] b;
    begin
      f_mul = (a[0] ? b : 8'd0) + (a[1] ? {b[6:0], 1'b0} : 8'd0) +
              (a[2] ? {b[5:0], 2'b00} : 8'd0) + (a[3] ? {b[4:0], 3'b000} : 8'd0);
    end
  endfunction

  // tensor operand slots: a0, a1, b0, b1 in two groups per index parity
  function automatic [3:0] f_quad;
    input [1:0] pos;
    begin
      case (pos)
        2'd0: f_quad = 4'd0;
        2'd1: f_quad = 4'd2;
        2'd2: f_quad = 4'd1;
        default: f_quad = 4'd3;
      endcase
    end
  endfunction

  function automatic [3:0] f_tensor_slot;
    input par;
    input [1:0] pos;
    begin
      f_tensor_slot = {1'b0, par, 2'b00} | f_quad(pos);
    end
  endfunction

  // accumulator pair of an index parity
  function automatic [3:0] f_acc_slot;
    input par;
    input m;
    begin
      f_acc_slot = {2'b01, par, m};
    end
  endfunction

  localparam [3:0] SLOT_FIN0 = 4'd8;
  localparam [3:0] SLOT_FIN1 = 4'd9;

  // automorphism source by index parity, the result in the next slot
  function automatic [3:0] f_auto_slot;
    input par;
    input dst;
    begin
      f_auto_slot = (par ? 4'd8 : 4'd6) | {3'd0, dst};
    end
  endfunction

  // key-switching operand kk of digit dd of a chunk
  function automatic [3:0] f_key_slot;
    input par;
    input [1:0] chunk;
    input dd;
    input [1:0] kk;
    begin
      if (!dd) begin
        f_key_slot = f_quad(kk);
      end else if (kk == 2'd0) begin
        f_key_slot = f_quad(2'd3);
      end else if (chunk == 2'd0) begin
        f_key_slot = f_acc_slot(par, kk == 2'd2);
      end else begin
        f_key_slot = (kk == 2'd2) ? SLOT_FIN1 : SLOT_FIN0;
      end
    end
  endfunction

  function automatic [9:0] f_onehot;
    input [3:0] slot;
    begin
      f_onehot = 10'd1 << slot;
    end
  endfunction

  wire t_lag = (cap_tmpl == T_TINTT) || (cap_tmpl == T_TSTORE) ||
               (cap_tmpl == T_KINTT) || (cap_tmpl == T_KSTORE) ||
               (cap_tmpl == T_FLOAD) || (cap_tmpl == T_FINISH) ||
               (cap_tmpl == T_FSTORE);
  wire t_next = (cap_tmpl == T_KLOADN);
  wire [IDX_W-1:0] idx = t_next ? cap_index + 1'b1 : t_lag ? cap_index - 1'b1 : cap_index;
  wire par = idx[0];
  wire [7:0] idx8 = {3'd0, idx};
  wire [7:0] l8 = {4'd0, prm_l};
  wire [7:0] k8 = {4'd0, prm_k};
  wire [7:0] alpha8 = {4'd0, prm_alpha};
  wire [7:0] span_t8 = {2'b00, span_tensor};
  wire [7:0] span_k8 = {2'b00, span_key};

  // tensor index: q then B
  wire t_isq = idx8 < l8;
  wire [7:0] t_boff = idx8 - l8;
  wire [4:0] t_entry = t_isq ? q_first + idx : b_first + t_boff[4:0];

  // key index: P then q
  wire k_isp = idx8 < alpha8;
  wire [7:0] k_qoff = idx8 - alpha8;
  wire [7:0] k_limb = k_isp ? l8 + idx8 : k_qoff;
  wire [4:0] k_entry = k_isp ? p_first + idx : q_first + k_qoff[4:0];

  // key operand of this template
  wire [1:0] k_chunk = t_next ? 2'd0 : cap_chunk;
  wire k_dd = t_next ? (cap_arg == 2'd3) : cap_digit;
  wire [1:0] k_kk = (t_next && (cap_arg == 2'd3)) ? 2'd0 : cap_arg;
  wire [3:0] k_digit = {1'b0, k_chunk, k_dd};
  wire [3:0] k_slot = f_key_slot(par, k_chunk, k_dd, k_kk);
  wire [4:0] k_first = {2'b00, cap_chunk, 1'b1};
  wire [1:0] k_ndig = (k_first < {1'b0, prm_dnum}) ? 2'd2 : 2'd1;
  wire [3:0] k_keyrow = {k_digit[2:0], 1'b0} + {2'b00, k_kk - 2'd1};

  // digit of MODUP: first limb and size
  wire [3:0] m_digit = {1'b0, cap_poly};
  wire m_long = m_digit < digit_extra;
  wire [7:0] m_start = f_mul(
      m_digit, {4'd0, digit_small}
  ) + (m_long ? {4'd0, m_digit} : {4'd0, digit_extra});
  wire [7:0] m_size = {4'd0, digit_small} + {7'd0, m_long};

  wire [3:0] arg4 = {2'b00, cap_arg};
  wire [3:0] poly4 = {3'b000, cap_arg[1]};


  always @(*) begin
    d_unit       = UNIT_NTT;
    d_slot       = 4'd0;
    d_inverse    = 1'b0;
    d_entry      = t_entry;
    d_mac_op     = MAC_TENSOR;
    d_mac_slots  = 32'd0;
    d_mac_ndig   = 2'd0;
    d_mac_acc_in = 1'b0;
    d_rd_mask    = 10'd0;
    d_wr_mask    = 10'd0;
    d_col_kind   = COL_LIFT;
    d_col_digit  = 3'd0;
    d_base0      = BASE_WS;
    d_limb0      = 8'd0;
    d_count0     = 8'd0;
    d_base1      = BASE_WS;
    d_limb1      = 8'd0;
    d_count1     = 8'd0;
    case (cap_tmpl)
      T_LIFT: begin
        d_unit     = UNIT_COL;
        d_col_kind = COL_LIFT;
        d_base0    = cap_arg[1] ? BASE_B : BASE_A;
        d_limb0    = cap_arg[0] ? l8 : 8'd0;
        d_count0   = l8;
        d_limb1    = f_mul(arg4, k8);
        d_count1   = k8;
      end
      T_TLOAD: begin
        d_unit    = UNIT_LOAD;
        d_slot    = f_tensor_slot(par, cap_arg);
        d_wr_mask = f_onehot(d_slot);
        if (t_isq) begin
          d_base0 = cap_arg[1] ? BASE_B : BASE_A;
          d_limb0 = (cap_arg[0] ? l8 : 8'd0) + idx8;
        end else begin
          d_limb0 = f_mul(arg4, k8) + t_boff;
        end
      end
      T_TNTT: begin
        d_slot    = f_tensor_slot(par, cap_arg);
        d_wr_mask = f_onehot(d_slot);
      end
      T_TENSOR: begin
        d_unit = UNIT_MAC;
        d_mac_op = MAC_TENSOR;
        d_mac_slots = {
          4'd0,
          f_tensor_slot(par, 2'd3),
          f_tensor_slot(par, 2'd2),
          f_tensor_slot(par, 2'd1),
          f_tensor_slot(par, 2'd3),
          f_tensor_slot(par, 2'd2),
          f_tensor_slot(par, 2'd1),
          f_tensor_slot(par, 2'd0)
        };
        d_rd_mask = f_onehot(f_tensor_slot(par, 2'd0));
        d_wr_mask = f_onehot(f_tensor_slot(par, 2'd1)) | f_onehot(f_tensor_slot(par, 2'd2)) |
            f_onehot(f_tensor_slot(par, 2'd3));
      end
      T_TINTT: begin
        d_slot    = f_tensor_slot(par, cap_arg + 2'd1);
        d_inverse = 1'b1;
        d_wr_mask = f_onehot(d_slot);
      end
      T_TSTORE: begin
        d_unit    = UNIT_STORE;
        d_slot    = f_tensor_slot(par, cap_arg + 2'd1);
        d_rd_mask = f_onehot(d_slot);
        d_limb0   = reg_ten + f_mul(arg4, span_t8) + idx8;
      end
      T_SCALEA: begin
        d_unit     = UNIT_COL;
        d_col_kind = COL_SCALE_A;
        d_limb0    = reg_ten + f_mul(arg4, span_t8);
        d_count0   = span_t8;
        d_limb1    = reg_z + f_mul(arg4, k8);
        d_count1   = k8;
      end
      T_SCALEB: begin
        d_unit     = UNIT_COL;
        d_col_kind = COL_SCALE_B;
        d_limb0    = reg_z + f_mul(arg4, k8);
        d_count0   = k8;
        d_count1   = l8;
        if (is_mul) begin
          d_base1 = BASE_OUT;
          d_limb1 = f_mul(arg4, l8);
        end else begin
          d_limb1 = reg_cp + f_mul(arg4, l8);
        end
      end
      T_MODUP: begin
        d_unit      = UNIT_COL;
        d_col_kind  = COL_MODUP;
        d_col_digit = cap_poly;
        d_limb0     = (ROTATION != 0) ? m_start : reg_cp + {l8[6:0], 1'b0} + m_start;
        d_count0    = m_size;
        d_limb1     = reg_ext + f_mul(m_digit, span_k8);
        d_count1    = span_k8;
      end
      T_KLOAD, T_KLOADN: begin
        d_unit    = UNIT_LOAD;
        d_slot    = k_slot;
        d_wr_mask = f_onehot(k_slot);
        if (k_kk == 2'd0) begin
          d_limb0 = reg_ext + f_mul(k_digit, span_k8) + k_limb;
        end else begin
          d_base0 = BASE_KEY;
          d_limb0 = f_mul(k_keyrow, span_k8) + k_limb;
        end
      end
      T_KNTT: begin
        d_entry   = k_entry;
        d_slot    = k_slot;
        d_wr_mask = f_onehot(k_slot);
      end
      T_KEYIP: begin
        d_unit = UNIT_MAC;
        d_entry = k_entry;
        d_mac_op = MAC_KEYIP;
        d_mac_ndig = k_ndig;
        d_mac_acc_in = cap_chunk != 2'd0;
        d_mac_slots[31:24] = {f_acc_slot(par, 1'b1), f_acc_slot(par, 1'b0)};
        d_mac_slots[11:0] = {
          f_key_slot(par, cap_chunk, 1'b0, 2'd2),
          f_key_slot(par, cap_chunk, 1'b0, 2'd1),
          f_key_slot(par, cap_chunk, 1'b0, 2'd0)
        };
        d_rd_mask = f_onehot(f_key_slot(par, cap_chunk, 1'b0, 2'd0)) |
            f_onehot(f_key_slot(par, cap_chunk, 1'b0, 2'd1)) |
            f_onehot(f_key_slot(par, cap_chunk, 1'b0, 2'd2));
        if (k_ndig == 2'd2) begin
          d_mac_slots[23:12] = {
            f_key_slot(par, cap_chunk, 1'b1, 2'd2),
            f_key_slot(par, cap_chunk, 1'b1, 2'd1),
            f_key_slot(par, cap_chunk, 1'b1, 2'd0)
          };
          d_rd_mask = d_rd_mask | f_onehot(f_key_slot(par, cap_chunk, 1'b1, 2'd0)) |
              f_onehot(f_key_slot(par, cap_chunk, 1'b1, 2'd1)) |
              f_onehot(f_key_slot(par, cap_chunk, 1'b1, 2'd2));
        end
        d_wr_mask = f_onehot(f_acc_slot(par, 1'b0)) | f_onehot(f_acc_slot(par, 1'b1));
      end
      T_KINTT: begin
        d_entry   = k_entry;
        d_slot    = f_acc_slot(par, cap_arg[0]);
        d_inverse = 1'b1;
        d_wr_mask = f_onehot(d_slot);
      end
      T_KSTORE: begin
        d_unit    = UNIT_STORE;
        d_slot    = f_acc_slot(par, cap_arg[0]);
        d_rd_mask = f_onehot(d_slot);
        d_limb0   = reg_accp + (cap_arg[0] ? alpha8 : 8'd0) + idx8;
      end
      T_PCONV: begin
        d_unit     = UNIT_COL;
        d_col_kind = COL_PCONV;
        d_limb0    = reg_accp + (cap_arg[0] ? alpha8 : 8'd0);
        d_count0   = alpha8;
        d_limb1    = reg_conv + (cap_arg[0] ? l8 : 8'd0);
        d_count1   = l8;
      end
      T_FLOAD: begin
        d_unit    = UNIT_LOAD;
        d_slot    = cap_arg[0] ? SLOT_FIN1 : SLOT_FIN0;
        d_wr_mask = f_onehot(d_slot);
        d_limb0   = (cap_arg[0] ? reg_cp : reg_conv) + f_mul(poly4, l8) + k_limb;
      end
      T_FINISH: begin
        d_unit = UNIT_MAC;
        d_entry = k_entry;
        d_mac_op = MAC_FINISH;
        d_mac_slots = {
          16'd0, f_acc_slot(par, cap_arg[0]), SLOT_FIN1, SLOT_FIN0, f_acc_slot(par, cap_arg[0])
        };
        d_rd_mask = f_onehot(SLOT_FIN0) | f_onehot(SLOT_FIN1);
        if ((ROTATION != 0) && cap_arg[0]) begin
          d_rd_mask = f_onehot(SLOT_FIN0);
        end
        d_wr_mask = f_onehot(f_acc_slot(par, cap_arg[0]));
      end
      T_FSTORE: begin
        d_unit    = UNIT_STORE;
        d_slot    = f_acc_slot(par, cap_arg[0]);
        d_rd_mask = f_onehot(d_slot);
        d_base0   = BASE_OUT;
        d_limb0   = (cap_arg[0] ? l8 : 8'd0) + k_limb;
      end
      T_ALOAD: begin
        if (ROTATION != 0) begin
          d_unit    = UNIT_LOAD;
          d_slot    = f_auto_slot(par, 1'b0);
          d_wr_mask = f_onehot(d_slot);
          d_base0   = BASE_A;
          d_limb0   = (cap_arg[0] ? l8 : 8'd0) + idx8;
        end
      end
      T_AUTO: begin
        if (ROTATION != 0) begin
          d_unit      = UNIT_AUTO;
          d_slot      = f_auto_slot(par, 1'b1);
          d_entry     = q_first + idx;
          d_mac_slots = {24'd0, f_auto_slot(par, 1'b1), f_auto_slot(par, 1'b0)};
          d_rd_mask   = f_onehot(f_auto_slot(par, 1'b0));
          d_wr_mask   = f_onehot(d_slot);
        end
      end
      T_ASTORE: begin
        if (ROTATION != 0) begin
          d_unit    = UNIT_STORE;
          d_slot    = f_auto_slot(par, 1'b1);
          d_rd_mask = f_onehot(d_slot);
          d_limb0   = (cap_arg[0] ? 8'd0 : reg_cp) + idx8;
        end
      end
      default: begin
      end
    endcase
  end

endmodule
