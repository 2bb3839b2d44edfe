// Microprogram of MUL and MUL_RELIN, or of the rotation opcodes when
// ROTATION is set. MUL and MUL_RELIN share the lift and tensor part, then MUL
// scales the three tensor polynomials into the output and MUL_RELIN goes on
// with key switching. The rotation program applies the automorphism to c1 and
// c0 through the workspace and then runs the same key switching. Both loops
// are skewed by one index: step j issues the forward work of index j and the
// inverse work of index j-1, so the NTT queue sees NTT(j) ahead of INTT(j-1).
module sm_seq_rom #(
    parameter ROTATION = 0
) (
    input      [ 6:0] pc,
    output reg [25:0] uop
);

  // The encoding header also carries the pass record constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "seq/sm_seq_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  function [UOP_W-1:0] f_pass;
    input [COND_W-1:0] cond;
    input [TMPL_W-1:0] tmpl;
    input [1:0] arg;
    begin
      f_pass = {UOP_W{1'b0}};
      f_pass[U_CTL+:CTL_W] = CTL_PASS;
      f_pass[U_COND+:COND_W] = cond;
      f_pass[U_TMPL+:TMPL_W] = tmpl;
      f_pass[U_ARG+:2] = arg;
    end
  endfunction

  // jump to target unless cond holds
  function [UOP_W-1:0] f_skip;
    input [COND_W-1:0] cond;
    input [PC_W-1:0] target;
    begin
      f_skip = {UOP_W{1'b0}};
      f_skip[U_CTL+:CTL_W] = CTL_SKIP;
      f_skip[U_COND+:COND_W] = cond;
      f_skip[U_TGT+:PC_W] = target;
    end
  endfunction

  function [UOP_W-1:0] f_loop;
    input [VAR_W-1:0] counter;
    begin
      f_loop = {UOP_W{1'b0}};
      f_loop[U_CTL+:CTL_W] = CTL_LOOP;
      f_loop[U_VAR+:VAR_W] = counter;
    end
  endfunction

  function [UOP_W-1:0] f_next;
    input [VAR_W-1:0] counter;
    input [BND_W-1:0] bound;
    input [PC_W-1:0] target;
    begin
      f_next = {UOP_W{1'b0}};
      f_next[U_CTL+:CTL_W] = CTL_NEXT;
      f_next[U_VAR+:VAR_W] = counter;
      f_next[U_BND+:BND_W] = bound;
      f_next[U_TGT+:PC_W] = target;
    end
  endfunction

  localparam [UOP_W-1:0] UOP_END = {{(UOP_W - CTL_W) {1'b0}}, CTL_END};

  // labels
  localparam [PC_W-1:0] L_TSTEP = 7'd5;
  localparam [PC_W-1:0] L_TLAG = 7'd15;
  localparam [PC_W-1:0] L_TNEXT = 7'd22;
  localparam [PC_W-1:0] L_RELIN = 7'd31;
  localparam [PC_W-1:0] L_HOIST = 7'd34;
  localparam [PC_W-1:0] L_MODUP = 7'd42;
  localparam [PC_W-1:0] L_KSTEP = 7'd49;
  localparam [PC_W-1:0] L_KDIGIT = 7'd51;
  localparam [PC_W-1:0] L_KOPND = 7'd52;
  localparam [PC_W-1:0] L_KLAG = 7'd66;
  localparam [PC_W-1:0] L_KFIN = 7'd76;
  localparam [PC_W-1:0] L_KNEXT = 7'd84;


  // rotation labels
  localparam [PC_W-1:0] R_HOIST = 7'd3;
  localparam [PC_W-1:0] R_C1 = 7'd10;
  localparam [PC_W-1:0] R_C1NEXT = 7'd16;
  localparam [PC_W-1:0] R_C0 = 7'd18;
  localparam [PC_W-1:0] R_KSTEP = 7'd23;
  localparam [PC_W-1:0] R_KDIGIT = 7'd25;
  localparam [PC_W-1:0] R_KOPND = 7'd26;
  localparam [PC_W-1:0] R_KLAG = 7'd40;
  localparam [PC_W-1:0] R_KFIN = 7'd50;
  localparam [PC_W-1:0] R_KNEXT = 7'd57;

  always @(*) begin
    if (ROTATION != 0) begin
      case (pc)
        // key limbs of the first index, so that sm_ntt has work in the prologue
        7'd0: uop = f_loop(V_INDEX);
        7'd1: uop = f_loop(V_CHUNK);
        7'd2: uop = f_loop(V_DIGIT);
        7'd3: uop = f_pass(CD_TRUE, T_KLOAD, 2'd1);
        7'd4: uop = f_pass(CD_TRUE, T_KNTT, 2'd1);
        7'd5: uop = f_pass(CD_TRUE, T_KLOAD, 2'd2);
        7'd6: uop = f_pass(CD_TRUE, T_KNTT, 2'd2);
        7'd7: uop = f_next(V_DIGIT, B_NDIG, R_HOIST);

        // sigma_g(c1) into AC1, and MODUP of a digit right after its last limb
        7'd8:  uop = f_loop(V_INDEX);
        7'd9:  uop = f_loop(V_POLY);
        7'd10: uop = f_pass(CD_TRUE, T_ALOAD, 2'd1);
        7'd11: uop = f_pass(CD_TRUE, T_AUTO, 2'd1);
        7'd12: uop = f_pass(CD_TRUE, T_ASTORE, 2'd1);
        7'd13: uop = f_skip(CD_DIGEND, R_C1NEXT);
        7'd14: uop = f_pass(CD_TRUE, T_MODUP, 2'd0);
        7'd15: uop = f_next(V_POLY, B_DNUM, R_C1NEXT);
        7'd16: uop = f_next(V_INDEX, B_QL, R_C1);

        // sigma_g(c0) into AC0, all of it ahead of the first FINISH
        7'd17: uop = f_loop(V_INDEX);
        7'd18: uop = f_pass(CD_TRUE, T_ALOAD, 2'd0);
        7'd19: uop = f_pass(CD_TRUE, T_AUTO, 2'd0);
        7'd20: uop = f_pass(CD_TRUE, T_ASTORE, 2'd0);
        7'd21: uop = f_next(V_INDEX, B_QL, R_C0);

        // key switching over P then q
        7'd22: uop = f_loop(V_INDEX);
        7'd23: uop = f_skip(CD_KLEAD, R_KLAG);
        7'd24: uop = f_loop(V_CHUNK);
        7'd25: uop = f_loop(V_DIGIT);
        7'd26: uop = f_pass(CD_KLOAD, T_KLOAD, 2'd0);
        7'd27: uop = f_pass(CD_TRUE, T_KNTT, 2'd0);
        7'd28: uop = f_pass(CD_KLOAD, T_KLOAD, 2'd1);
        7'd29: uop = f_pass(CD_KNTT, T_KNTT, 2'd1);
        7'd30: uop = f_pass(CD_KLOAD, T_KLOAD, 2'd2);
        7'd31: uop = f_pass(CD_KNTT, T_KNTT, 2'd2);
        7'd32: uop = f_next(V_DIGIT, B_NDIG, R_KOPND);
        7'd33: uop = f_pass(CD_TRUE, T_KEYIP, 2'd0);
        7'd34: uop = f_next(V_CHUNK, B_CHUNKS, R_KDIGIT);
        7'd35: uop = f_skip(CD_NEXTK, R_KLAG);
        7'd36: uop = f_pass(CD_TRUE, T_KLOADN, 2'd0);
        7'd37: uop = f_pass(CD_TRUE, T_KLOADN, 2'd1);
        7'd38: uop = f_pass(CD_TRUE, T_KLOADN, 2'd2);
        7'd39: uop = f_pass(CD_DNUM2, T_KLOADN, 2'd3);

        // acc1 has no c' term, so FINISH 1 skips its third operand
        7'd40:   uop = f_skip(CD_LAG, R_KNEXT);
        7'd41:   uop = f_pass(CD_TRUE, T_KINTT, 2'd0);
        7'd42:   uop = f_pass(CD_TRUE, T_KINTT, 2'd1);
        7'd43:   uop = f_skip(CD_LAGP, R_KFIN);
        7'd44:   uop = f_pass(CD_TRUE, T_KSTORE, 2'd0);
        7'd45:   uop = f_pass(CD_TRUE, T_KSTORE, 2'd1);
        7'd46:   uop = f_skip(CD_LASTP, R_KNEXT);
        7'd47:   uop = f_pass(CD_TRUE, T_PCONV, 2'd0);
        7'd48:   uop = f_pass(CD_TRUE, T_PCONV, 2'd1);
        7'd49:   uop = f_skip(CD_FALSE, R_KNEXT);
        7'd50:   uop = f_pass(CD_TRUE, T_FLOAD, 2'd0);
        7'd51:   uop = f_pass(CD_TRUE, T_FLOAD, 2'd1);
        7'd52:   uop = f_pass(CD_TRUE, T_FINISH, 2'd0);
        7'd53:   uop = f_pass(CD_TRUE, T_FSTORE, 2'd0);
        7'd54:   uop = f_pass(CD_TRUE, T_FLOAD, 2'd2);
        7'd55:   uop = f_pass(CD_TRUE, T_FINISH, 2'd1);
        7'd56:   uop = f_pass(CD_TRUE, T_FSTORE, 2'd1);
        7'd57:   uop = f_next(V_INDEX, B_KEY, R_KSTEP);
        default: uop = UOP_END;
      endcase
    end else begin
      case (pc)
        // lift a0, a1, b0, b1
        7'd0: uop = f_pass(CD_TRUE, T_LIFT, 2'd0);
        7'd1: uop = f_pass(CD_TRUE, T_LIFT, 2'd1);
        7'd2: uop = f_pass(CD_TRUE, T_LIFT, 2'd2);
        7'd3: uop = f_pass(CD_TRUE, T_LIFT, 2'd3);

        // tensor over q then B
        7'd4:  uop = f_loop(V_INDEX);
        7'd5:  uop = f_skip(CD_TLEAD, L_TLAG);
        7'd6:  uop = f_pass(CD_TRUE, T_TLOAD, 2'd0);
        7'd7:  uop = f_pass(CD_TRUE, T_TNTT, 2'd0);
        7'd8:  uop = f_pass(CD_TRUE, T_TLOAD, 2'd1);
        7'd9:  uop = f_pass(CD_TRUE, T_TNTT, 2'd1);
        7'd10: uop = f_pass(CD_TRUE, T_TLOAD, 2'd2);
        7'd11: uop = f_pass(CD_TRUE, T_TNTT, 2'd2);
        7'd12: uop = f_pass(CD_TRUE, T_TLOAD, 2'd3);
        7'd13: uop = f_pass(CD_TRUE, T_TNTT, 2'd3);
        7'd14: uop = f_pass(CD_TRUE, T_TENSOR, 2'd0);
        7'd15: uop = f_skip(CD_LAG, L_TNEXT);
        7'd16: uop = f_pass(CD_TRUE, T_TINTT, 2'd0);
        7'd17: uop = f_pass(CD_TRUE, T_TSTORE, 2'd0);
        7'd18: uop = f_pass(CD_TRUE, T_TINTT, 2'd1);
        7'd19: uop = f_pass(CD_TRUE, T_TSTORE, 2'd1);
        7'd20: uop = f_pass(CD_TRUE, T_TINTT, 2'd2);
        7'd21: uop = f_pass(CD_TRUE, T_TSTORE, 2'd2);
        7'd22: uop = f_next(V_INDEX, B_TENSOR, L_TSTEP);
        7'd23: uop = f_skip(CD_MUL, L_RELIN);

        // MUL: scale c0, c1, c2 into the output
        7'd24: uop = f_pass(CD_TRUE, T_SCALEA, 2'd0);
        7'd25: uop = f_pass(CD_TRUE, T_SCALEB, 2'd0);
        7'd26: uop = f_pass(CD_TRUE, T_SCALEA, 2'd1);
        7'd27: uop = f_pass(CD_TRUE, T_SCALEB, 2'd1);
        7'd28: uop = f_pass(CD_TRUE, T_SCALEA, 2'd2);
        7'd29: uop = f_pass(CD_TRUE, T_SCALEB, 2'd2);
        7'd30: uop = UOP_END;

        // MUL_RELIN: key limbs of the first index go ahead of SCALE c2, so that
        // the NTT has work while SCALE c2 and MODUP hold up key switching
        7'd31: uop = f_loop(V_INDEX);
        7'd32: uop = f_loop(V_CHUNK);
        7'd33: uop = f_loop(V_DIGIT);
        7'd34: uop = f_pass(CD_TRUE, T_KLOAD, 2'd1);
        7'd35: uop = f_pass(CD_TRUE, T_KNTT, 2'd1);
        7'd36: uop = f_pass(CD_TRUE, T_KLOAD, 2'd2);
        7'd37: uop = f_pass(CD_TRUE, T_KNTT, 2'd2);
        7'd38: uop = f_next(V_DIGIT, B_NDIG, L_HOIST);

        // c2 first so that MODUP can start
        7'd39: uop = f_pass(CD_TRUE, T_SCALEA, 2'd2);
        7'd40: uop = f_pass(CD_TRUE, T_SCALEB, 2'd2);
        7'd41: uop = f_loop(V_POLY);
        7'd42: uop = f_pass(CD_TRUE, T_MODUP, 2'd0);
        7'd43: uop = f_next(V_POLY, B_DNUM, L_MODUP);
        7'd44: uop = f_pass(CD_TRUE, T_SCALEA, 2'd0);
        7'd45: uop = f_pass(CD_TRUE, T_SCALEB, 2'd0);
        7'd46: uop = f_pass(CD_TRUE, T_SCALEA, 2'd1);
        7'd47: uop = f_pass(CD_TRUE, T_SCALEB, 2'd1);

        // key switching over P then q
        7'd48: uop = f_loop(V_INDEX);
        7'd49: uop = f_skip(CD_KLEAD, L_KLAG);
        7'd50: uop = f_loop(V_CHUNK);
        7'd51: uop = f_loop(V_DIGIT);
        7'd52: uop = f_pass(CD_KLOAD, T_KLOAD, 2'd0);
        7'd53: uop = f_pass(CD_TRUE, T_KNTT, 2'd0);
        7'd54: uop = f_pass(CD_KLOAD, T_KLOAD, 2'd1);
        7'd55: uop = f_pass(CD_KNTT, T_KNTT, 2'd1);
        7'd56: uop = f_pass(CD_KLOAD, T_KLOAD, 2'd2);
        7'd57: uop = f_pass(CD_KNTT, T_KNTT, 2'd2);
        7'd58: uop = f_next(V_DIGIT, B_NDIG, L_KOPND);
        7'd59: uop = f_pass(CD_TRUE, T_KEYIP, 2'd0);
        7'd60: uop = f_next(V_CHUNK, B_CHUNKS, L_KDIGIT);

        // the quad of the next index, loaded as soon as the last KEYIP frees it
        7'd61: uop = f_skip(CD_NEXTK, L_KLAG);
        7'd62: uop = f_pass(CD_TRUE, T_KLOADN, 2'd0);
        7'd63: uop = f_pass(CD_TRUE, T_KLOADN, 2'd1);
        7'd64: uop = f_pass(CD_TRUE, T_KLOADN, 2'd2);
        7'd65: uop = f_pass(CD_DNUM2, T_KLOADN, 2'd3);

        // inverse NTTs of the previous index, then store or finish
        7'd66:   uop = f_skip(CD_LAG, L_KNEXT);
        7'd67:   uop = f_pass(CD_TRUE, T_KINTT, 2'd0);
        7'd68:   uop = f_pass(CD_TRUE, T_KINTT, 2'd1);
        7'd69:   uop = f_skip(CD_LAGP, L_KFIN);
        7'd70:   uop = f_pass(CD_TRUE, T_KSTORE, 2'd0);
        7'd71:   uop = f_pass(CD_TRUE, T_KSTORE, 2'd1);
        7'd72:   uop = f_skip(CD_LASTP, L_KNEXT);
        7'd73:   uop = f_pass(CD_TRUE, T_PCONV, 2'd0);
        7'd74:   uop = f_pass(CD_TRUE, T_PCONV, 2'd1);
        7'd75:   uop = f_skip(CD_FALSE, L_KNEXT);
        7'd76:   uop = f_pass(CD_TRUE, T_FLOAD, 2'd0);
        7'd77:   uop = f_pass(CD_TRUE, T_FLOAD, 2'd1);
        7'd78:   uop = f_pass(CD_TRUE, T_FINISH, 2'd0);
        7'd79:   uop = f_pass(CD_TRUE, T_FSTORE, 2'd0);
        7'd80:   uop = f_pass(CD_TRUE, T_FLOAD, 2'd2);
        7'd81:   uop = f_pass(CD_TRUE, T_FLOAD, 2'd3);
        7'd82:   uop = f_pass(CD_TRUE, T_FINISH, 2'd1);
        7'd83:   uop = f_pass(CD_TRUE, T_FSTORE, 2'd1);
        7'd84:   uop = f_next(V_INDEX, B_KEY, L_KSTEP);
        default: uop = UOP_END;
      endcase
    end
  end

endmodule
