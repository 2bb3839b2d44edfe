// Pass sequencer. It takes one command at a time from sm_cmd, latches and
// checks its parameter set, derives the digit split and the workspace layout,
// then runs the microprogram that expands the command into passes. The passes
// wait in per-unit queues until the slot scoreboard and the workspace ready
// bits allow them. A DMA error aborts the units, and the status goes back to
// sm_cmd once every pass has finished or been dropped. With ROTATION set it
// runs the rotation opcodes instead, with the Galois element and its inverse
// from sm_auto_galois and the automorphism passes queued for sm_auto.
module sm_seq #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40,
    parameter ROTATION = 0
) (
    input clk,
    input rst_n,

    // command from sm_cmd
    input                   cmd_valid,
    output                  cmd_ready,
    input  [           7:0] cmd_opcode,
    input  [           2:0] cmd_set,
    input  [AXI_ADDR_W-1:0] cmd_addr_a,
    input  [AXI_ADDR_W-1:0] cmd_addr_b,
    input  [AXI_ADDR_W-1:0] cmd_addr_key,
    input  [AXI_ADDR_W-1:0] cmd_addr_out,
    input  [          31:0] cmd_galois,
    output                  cpl_valid,
    input                   cpl_ready,
    output [           1:0] cpl_status,

    // parameter sets and prime table port A in sm_cmd
    output [           2:0] set_sel,
    input  [          31:0] set_cfg,
    input  [          31:0] set_t,
    input  [          31:0] set_bases,
    input  [          31:0] set_consts,
    input  [AXI_ADDR_W-1:0] ws_base,
    output [           4:0] tbl_entry,
    input  [          31:0] tbl_p,
    input  [          31:0] tbl_mu,
    input  [          31:0] tbl_psi,
    input  [          31:0] tbl_psi_inv,
    input  [          31:0] tbl_n_inv,
    input  [          31:0] tbl_p_inv,
    input  [          31:0] tbl_half_p,

    // limb transfers on sm_dma port 0
    output                  x_valid,
    input                   x_ready,
    output                  x_write,
    output [AXI_ADDR_W-1:0] x_addr,
    output [  LOGN_MAX-3:0] x_words,
    output [           3:0] x_slot,
    output [  LOGN_MAX-4:0] x_word,
    output [           7:0] x_tag,
    input                   x_rd_done,
    input  [           7:0] x_rd_done_tag,
    input                   x_wr_done,
    input  [           7:0] x_wr_done_tag,

    // NTT pass queue
    output        ntt_valid,
    input         ntt_ready,
    output [ 3:0] ntt_slot,
    output        ntt_inverse,
    output [ 4:0] ntt_logn,
    output [31:0] ntt_p,
    output [31:0] ntt_mu,
    output [31:0] ntt_root,
    output [31:0] ntt_n_inv,
    input         ntt_done,

    // MAC pass queue
    output           mac_valid,
    input            mac_ready,
    output [    1:0] mac_op,
    output [8*4-1:0] mac_slots,
    output [    1:0] mac_ndig,
    output           mac_acc_in,
    output [    4:0] mac_logn,
    output [   31:0] mac_p,
    output [   31:0] mac_mu,
    output [   31:0] mac_half_p,
    output [   31:0] mac_p_inv,
    output           mac_skip_c,
    input            mac_done,

    // column pass queue
    output                  col_valid,
    input                   col_ready,
    output [           2:0] col_kind,
    output [           2:0] col_digit,
    output [          12:0] col_dir,
    output [           4:0] col_logn,
    output [AXI_ADDR_W-1:0] col_in_base,
    output [AXI_ADDR_W-1:0] col_out_base,
    input                   col_done,

    // automorphism pass queue
    output              auto_valid,
    input               auto_ready,
    output [       3:0] auto_src_slot,
    output [       3:0] auto_dst_slot,
    output [       4:0] auto_logn,
    output [      31:0] auto_p,
    output [LOGN_MAX:0] auto_h,
    input               auto_done,
    input               auto_idle,

    // errors and abort
    input  dma_err_valid,
    output unit_abort,
    input  dma_idle,
    input  ntt_idle,
    input  mac_idle,
    input  col_idle
);

  // The shared definitions carry constants and helpers this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = AXI_ADDR_W;

  // command states
  localparam ST_W = 4;
  localparam [ST_W-1:0] S_IDLE = 4'd0;
  localparam [ST_W-1:0] S_LATCH = 4'd1;
  localparam [ST_W-1:0] S_CHECK = 4'd2;
  localparam [ST_W-1:0] S_DIVIDE = 4'd3;
  localparam [ST_W-1:0] S_CHECK_P = 4'd4;
  localparam [ST_W-1:0] S_LAYOUT = 4'd5;
  localparam [ST_W-1:0] S_START = 4'd6;
  localparam [ST_W-1:0] S_RUN = 4'd7;
  localparam [ST_W-1:0] S_SETTLE = 4'd8;
  localparam [ST_W-1:0] S_ABORT = 4'd9;
  localparam [ST_W-1:0] S_FLUSH = 4'd10;
  localparam [ST_W-1:0] S_CPL = 4'd11;
  localparam [ST_W-1:0] S_GALOIS = 4'd12;

  // parameter set fields
  localparam CFG_LOGN = 0;
  localparam CFG_L = 8;
  localparam CFG_K = 12;
  localparam CFG_DNUM = 16;
  localparam CFG_VALID = 31;
  localparam BASES_Q = 0;
  localparam BASES_B = 8;
  localparam BASES_P = 16;
  localparam PAGE_BITS = 12;

  // cycles from the abort until the idle flags are believed, and from the
  // last completion until the error flag is believed
  localparam WAIT_W = 2;
  localparam [WAIT_W-1:0] ABORT_WAIT = 2'd2;
  localparam [WAIT_W-1:0] SETTLE_WAIT = 2'd2;

  reg [ST_W-1:0] state_reg;
  reg [STATUS_W-1:0] status_reg;
  reg [WAIT_W-1:0] wait_reg;

  // command
  reg [OP_W-1:0] opcode_reg;
  reg [PSET_W-1:0] set_reg;
  reg [AW-1:0] addr_a_reg;
  reg [AW-1:0] addr_b_reg;
  reg [AW-1:0] addr_key_reg;
  reg [AW-1:0] addr_out_reg;
  reg [AW-1:0] addr_ws_reg;

  // parameter set
  reg set_valid_reg;
  reg [LOGN_FW-1:0] logn_reg;
  reg [CNT_W-1:0] l_reg;
  reg [CNT_W-1:0] k_reg;
  reg [CNT_W-1:0] dnum_reg;
  reg [T_W-1:0] t_reg;
  reg [ENTRY_W-1:0] q_first_reg;
  reg [ENTRY_W-1:0] b_first_reg;
  reg [ENTRY_W-1:0] p_first_reg;
  reg [CONST_AW-1:0] consts_reg;

  // digit split and layout
  reg [CNT_W-1:0] small_reg;
  reg [CNT_W-1:0] extra_reg;
  reg [CNT_W-1:0] alpha_reg;
  reg [7:0] reg_ten_reg;
  reg [7:0] reg_z_reg;
  reg [7:0] reg_cp_reg;
  reg [7:0] reg_ext_reg;
  reg [7:0] reg_accp_reg;
  reg [7:0] reg_conv_reg;

  // register fields outside the ones listed in the parameter set layout
  wire unused_set_bits = (|set_t[31:T_W]) || (|set_bases[31:21]) || (|set_bases[15:13]) ||
                         (|set_bases[7:5]) || (|set_consts[31:CONST_AW]);

  wire cmd_fire = cmd_valid && cmd_ready;
  wire is_mul = opcode_reg == OP_MUL;
  wire is_relin = opcode_reg == OP_MUL_RELIN;
  wire is_rotation = (opcode_reg == OP_ROTATE) || (opcode_reg == OP_CONJ) ||
                     (opcode_reg == OP_GALOIS);

  wire expand_ended;
  wire galois_done;
  wire issue_drained;
  wire units_idle = dma_idle && ntt_idle && mac_idle && col_idle && ((ROTATION == 0) || auto_idle);

  // field checks that need no digit split
  wire [5:0] q_end = {1'b0, q_first_reg} + {2'b00, l_reg};
  wire [5:0] b_end = {1'b0, b_first_reg} + {2'b00, k_reg};
  wire bad_opcode = (ROTATION != 0) ? !is_rotation : (!is_mul && !is_relin);
  wire bad_logn = ({27'd0, logn_reg} < LOGN_MIN) || ({27'd0, logn_reg} > LOGN_MAX);
  wire bad_l = (l_reg == {CNT_W{1'b0}}) || ({{(32 - CNT_W) {1'b0}}, l_reg} > L_MAX);
  wire bad_dnum = (dnum_reg == {CNT_W{1'b0}}) || (dnum_reg > l_reg);
  wire bad_k = (k_reg == {CNT_W{1'b0}}) || ({{(32 - CNT_W) {1'b0}}, k_reg} > K_MAX);
  wire bad_t = (t_reg < 2) || (t_reg > T_MAX);
  // the rotation build uses neither t, k, the B run nor ADDR_B
  wire bad_runs = (q_end > ENTRIES) || ((ROTATION == 0) && (b_end > ENTRIES));
  wire bad_align = (|addr_a_reg[PAGE_BITS-1:0]) ||
                   ((ROTATION == 0) && (|addr_b_reg[PAGE_BITS-1:0])) ||
                   (|addr_out_reg[PAGE_BITS-1:0]) ||
                   ((is_relin || (ROTATION != 0)) && (|addr_key_reg[PAGE_BITS-1:0]));
  wire bad_first = bad_opcode || !set_valid_reg || bad_logn || bad_l || bad_dnum ||
                   ((ROTATION == 0) && (bad_k || bad_t)) || bad_runs || bad_align;

  // checks after the split
  wire [5:0] p_end = {1'b0, p_first_reg} + {2'b00, alpha_reg};
  wire [13:0] dir_end = {1'b0, consts_reg} + 14'd4 + {10'd0, dnum_reg};
  wire bad_galois;
  wire bad_second = (p_end > ENTRIES) || (dir_end > CONST_DEPTH) || bad_galois;

  // layout in limbs
  wire [7:0] span_tensor = {4'd0, l_reg} + {4'd0, k_reg};
  wire [7:0] span_key = {4'd0, l_reg} + {4'd0, alpha_reg};
  wire [7:0] ext_limbs = (dnum_reg[0] ? span_key : 8'd0) +
                         (dnum_reg[1] ? {span_key[6:0], 1'b0} : 8'd0) +
                         (dnum_reg[2] ? {span_key[5:0], 2'b00} : 8'd0) +
                         (dnum_reg[3] ? {span_key[4:0], 3'b000} : 8'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= S_IDLE;
      status_reg <= ST_DONE;
      wait_reg   <= {WAIT_W{1'b0}};
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (cmd_fire) begin
            state_reg <= S_LATCH;
          end
        end
        S_LATCH: begin
          state_reg <= S_CHECK;
        end
        S_CHECK: begin
          if (bad_first) begin
            status_reg <= ST_BAD_PARAM;
            state_reg  <= S_CPL;
          end else begin
            state_reg <= S_DIVIDE;
          end
        end
        S_DIVIDE: begin
          if (extra_reg < dnum_reg) begin
            state_reg <= S_CHECK_P;
          end
        end
        S_CHECK_P: begin
          if (bad_second) begin
            status_reg <= ST_BAD_PARAM;
            state_reg  <= S_CPL;
          end else begin
            state_reg <= S_LAYOUT;
          end
        end
        S_LAYOUT: begin
          state_reg <= (ROTATION != 0) ? S_GALOIS : S_START;
        end
        S_GALOIS: begin
          if (galois_done) begin
            state_reg <= S_START;
          end
        end
        S_START: begin
          state_reg <= S_RUN;
        end
        S_RUN: begin
          wait_reg <= {WAIT_W{1'b0}};
          if (dma_err_valid) begin
            state_reg <= S_ABORT;
          end else if (expand_ended && issue_drained) begin
            state_reg <= S_SETTLE;
          end
        end
        S_SETTLE: begin
          wait_reg <= wait_reg + 1'b1;
          if (dma_err_valid) begin
            wait_reg  <= {WAIT_W{1'b0}};
            state_reg <= S_ABORT;
          end else if (wait_reg == SETTLE_WAIT) begin
            status_reg <= ST_DONE;
            state_reg  <= S_CPL;
          end
        end
        S_ABORT: begin
          if (wait_reg != ABORT_WAIT) begin
            wait_reg <= wait_reg + 1'b1;
          end else if (units_idle) begin
            state_reg <= S_FLUSH;
          end
        end
        S_FLUSH: begin
          if (issue_drained) begin
            status_reg <= ST_AXI_ERROR;
            state_reg  <= S_CPL;
          end
        end
        S_CPL: begin
          if (cpl_ready) begin
            state_reg <= S_IDLE;
          end
        end
        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

  // command and parameter set
  always @(posedge clk) begin
    if (!rst_n) begin
      set_reg <= {PSET_W{1'b0}};
    end else if (cmd_fire) begin
      set_reg <= cmd_set;
    end
  end

  always @(posedge clk) begin
    if (cmd_fire) begin
      opcode_reg   <= cmd_opcode;
      addr_a_reg   <= cmd_addr_a;
      addr_b_reg   <= cmd_addr_b;
      addr_key_reg <= cmd_addr_key;
      addr_out_reg <= cmd_addr_out;
    end
    if (state_reg == S_LATCH) begin
      set_valid_reg <= set_cfg[CFG_VALID];
      logn_reg      <= set_cfg[CFG_LOGN+:LOGN_FW];
      l_reg         <= set_cfg[CFG_L+:CNT_W];
      k_reg         <= set_cfg[CFG_K+:CNT_W];
      dnum_reg      <= set_cfg[CFG_DNUM+:CNT_W];
      t_reg         <= set_t[T_W-1:0];
      q_first_reg   <= set_bases[BASES_Q+:ENTRY_W];
      b_first_reg   <= set_bases[BASES_B+:ENTRY_W];
      p_first_reg   <= set_bases[BASES_P+:ENTRY_W];
      consts_reg    <= set_consts[CONST_AW-1:0];
      addr_ws_reg   <= ws_base;
    end
  end

  // digit split by repeated subtraction: small = l / dnum, extra = l % dnum
  always @(posedge clk) begin
    if (state_reg == S_CHECK) begin
      small_reg <= {CNT_W{1'b0}};
      extra_reg <= l_reg;
    end else if (state_reg == S_DIVIDE) begin
      if (extra_reg >= dnum_reg) begin
        small_reg <= small_reg + 1'b1;
        extra_reg <= extra_reg - dnum_reg;
      end else begin
        alpha_reg <= small_reg + {{(CNT_W - 1) {1'b0}}, extra_reg != {CNT_W{1'b0}}};
      end
    end
  end

  // workspace regions: LIFT, TEN, Z, CP, EXT, ACCP, CONV
  always @(posedge clk) begin
    if (state_reg == S_CHECK_P) begin
      reg_ten_reg <= {2'b00, k_reg, 2'b00};
      reg_z_reg <= {2'b00, k_reg, 2'b00} + span_tensor + {span_tensor[6:0], 1'b0};
      reg_cp_reg  <= {2'b00, k_reg, 2'b00} + span_tensor + {span_tensor[6:0], 1'b0} +
                     {4'd0, k_reg} + {3'd0, k_reg, 1'b0};
      reg_ext_reg <= {2'b00, k_reg, 2'b00} + span_tensor + {span_tensor[6:0], 1'b0} +
                     {4'd0, k_reg} + {3'd0, k_reg, 1'b0} +
                     {4'd0, l_reg} + {3'd0, l_reg, 1'b0};
      // rotation: AC1, AC0, then EXT, and FINISH takes sigma_g(c0) from AC0 as c'
      if (ROTATION != 0) begin
        reg_cp_reg  <= {4'd0, l_reg};
        reg_ext_reg <= {3'd0, l_reg, 1'b0};
      end
    end
    if (state_reg == S_LAYOUT) begin
      reg_accp_reg <= reg_ext_reg + ext_limbs;
      reg_conv_reg <= reg_ext_reg + ext_limbs + {3'd0, alpha_reg, 1'b0};
    end
  end

  // Galois element checks and g, h for the rotation build
  generate
    if (ROTATION != 0) begin : g_galois
      reg  [GALOIS_W-1:0] galois_reg;
      reg  [GALOIS_W-1:0] step_abs_reg;
      wire [  LOGN_MAX:0] galois_g;

      always @(posedge clk) begin
        if (cmd_fire) begin
          galois_reg <= cmd_galois;
        end
        if (state_reg == S_LATCH) begin
          step_abs_reg <= galois_reg[GALOIS_W-1] ? -galois_reg : galois_reg;
        end
      end

      // bits at or above N/2 for the step, at or above 2N for g
      wire [GALOIS_W-1:0] step_mask = {GALOIS_W{1'b1}} << (logn_reg - 5'd1);
      wire [GALOIS_W-1:0] g_mask = {GALOIS_W{1'b1}} << (logn_reg + 5'd1);
      wire bad_step = (opcode_reg == OP_ROTATE) && (|(step_abs_reg & step_mask));
      wire bad_g = (opcode_reg == OP_GALOIS) && (!galois_reg[0] || (|(galois_reg & g_mask)));

      assign bad_galois = bad_step || bad_g;

      sm_auto_galois #(
          .LOGN_MAX(LOGN_MAX)
      ) u_galois (
          .clk   (clk),
          .rst_n (rst_n),
          .start (state_reg == S_LAYOUT),
          .opcode(opcode_reg),
          .arg   (galois_reg),
          .logn  (logn_reg),
          .done  (galois_done),
          .g     (galois_g),
          .h     (auto_h)
      );

      // g itself is not needed once h is known
      wire unused_galois_g = |galois_g;
    end else begin : g_no_galois
      assign bad_galois  = 1'b0;
      assign galois_done = 1'b0;
      assign auto_h      = {(LOGN_MAX + 1) {1'b0}};
      wire unused_galois = (|cmd_galois) || auto_idle || is_rotation;
    end
  endgenerate

  // expansion and issue
  wire          pr_valid;
  wire          pr_ready;
  wire [   2:0] pr_unit;
  wire [   3:0] pr_slot;
  wire          pr_inverse;
  wire [   4:0] pr_entry;
  wire [   1:0] pr_mac_op;
  wire [  31:0] pr_mac_slots;
  wire [   1:0] pr_mac_ndig;
  wire          pr_mac_acc_in;
  wire [   9:0] pr_rd_mask;
  wire [   9:0] pr_wr_mask;
  wire [   2:0] pr_col_kind;
  wire [   2:0] pr_col_digit;
  wire [AW-1:0] pr_addr0;
  wire [AW-1:0] pr_addr1;
  wire          pr_ws0;
  wire [   7:0] pr_lo0;
  wire [   7:0] pr_hi0;
  wire          pr_ws1;
  wire [   7:0] pr_lo1;
  wire [   7:0] pr_hi1;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 255:0] ws_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire          running = (state_reg == S_RUN) || (state_reg == S_SETTLE);

  sm_seq_expand #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .ROTATION   (ROTATION)
  ) u_expand (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        ((state_reg == S_START) || (state_reg == S_FLUSH)),
      .halt         (state_reg != S_RUN),
      .is_mul       (is_mul),
      .logn         (logn_reg),
      .prm_l        (l_reg),
      .prm_k        (k_reg),
      .prm_dnum     (dnum_reg),
      .prm_alpha    (alpha_reg),
      .digit_small  (small_reg),
      .digit_extra  (extra_reg),
      .q_first      (q_first_reg),
      .b_first      (b_first_reg),
      .p_first      (p_first_reg),
      .reg_ten      (reg_ten_reg),
      .reg_z        (reg_z_reg),
      .reg_cp       (reg_cp_reg),
      .reg_ext      (reg_ext_reg),
      .reg_accp     (reg_accp_reg),
      .reg_conv     (reg_conv_reg),
      .addr_a       (addr_a_reg),
      .addr_b       (addr_b_reg),
      .addr_key     (addr_key_reg),
      .addr_out     (addr_out_reg),
      .addr_ws      (addr_ws_reg),
      .pr_valid     (pr_valid),
      .pr_ready     (pr_ready),
      .pr_unit      (pr_unit),
      .pr_slot      (pr_slot),
      .pr_inverse   (pr_inverse),
      .pr_entry     (pr_entry),
      .pr_mac_op    (pr_mac_op),
      .pr_mac_slots (pr_mac_slots),
      .pr_mac_ndig  (pr_mac_ndig),
      .pr_mac_acc_in(pr_mac_acc_in),
      .pr_rd_mask   (pr_rd_mask),
      .pr_wr_mask   (pr_wr_mask),
      .pr_col_kind  (pr_col_kind),
      .pr_col_digit (pr_col_digit),
      .pr_addr0     (pr_addr0),
      .pr_addr1     (pr_addr1),
      .pr_ws0       (pr_ws0),
      .pr_lo0       (pr_lo0),
      .pr_hi0       (pr_hi0),
      .pr_ws1       (pr_ws1),
      .pr_lo1       (pr_lo1),
      .pr_hi1       (pr_hi1),
      .ended        (expand_ended)
  );

  sm_seq_issue #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .ROTATION   (ROTATION)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (state_reg == S_START),
      .flush        (state_reg == S_FLUSH),
      .run          (running),
      .track        (running),
      .logn         (logn_reg),
      .dir          (consts_reg),
      .pr_valid     (pr_valid),
      .pr_ready     (pr_ready),
      .pr_unit      (pr_unit),
      .pr_slot      (pr_slot),
      .pr_inverse   (pr_inverse),
      .pr_entry     (pr_entry),
      .pr_mac_op    (pr_mac_op),
      .pr_mac_slots (pr_mac_slots),
      .pr_mac_ndig  (pr_mac_ndig),
      .pr_mac_acc_in(pr_mac_acc_in),
      .pr_rd_mask   (pr_rd_mask),
      .pr_wr_mask   (pr_wr_mask),
      .pr_col_kind  (pr_col_kind),
      .pr_col_digit (pr_col_digit),
      .pr_addr0     (pr_addr0),
      .pr_addr1     (pr_addr1),
      .pr_ws0       (pr_ws0),
      .pr_lo0       (pr_lo0),
      .pr_hi0       (pr_hi0),
      .pr_ws1       (pr_ws1),
      .pr_lo1       (pr_lo1),
      .pr_hi1       (pr_hi1),
      .tbl_entry    (tbl_entry),
      .tbl_p        (tbl_p),
      .tbl_mu       (tbl_mu),
      .tbl_psi      (tbl_psi),
      .tbl_psi_inv  (tbl_psi_inv),
      .tbl_n_inv    (tbl_n_inv),
      .tbl_p_inv    (tbl_p_inv),
      .tbl_half_p   (tbl_half_p),
      .x_valid      (x_valid),
      .x_ready      (x_ready),
      .x_write      (x_write),
      .x_addr       (x_addr),
      .x_words      (x_words),
      .x_slot       (x_slot),
      .x_word       (x_word),
      .x_tag        (x_tag),
      .x_rd_done    (x_rd_done),
      .x_rd_done_tag(x_rd_done_tag),
      .x_wr_done    (x_wr_done),
      .x_wr_done_tag(x_wr_done_tag),
      .ntt_valid    (ntt_valid),
      .ntt_ready    (ntt_ready),
      .ntt_slot     (ntt_slot),
      .ntt_inverse  (ntt_inverse),
      .ntt_p        (ntt_p),
      .ntt_mu       (ntt_mu),
      .ntt_root     (ntt_root),
      .ntt_n_inv    (ntt_n_inv),
      .ntt_done     (ntt_done),
      .mac_valid    (mac_valid),
      .mac_ready    (mac_ready),
      .mac_op       (mac_op),
      .mac_slots    (mac_slots),
      .mac_ndig     (mac_ndig),
      .mac_acc_in   (mac_acc_in),
      .mac_p        (mac_p),
      .mac_mu       (mac_mu),
      .mac_half_p   (mac_half_p),
      .mac_p_inv    (mac_p_inv),
      .mac_skip_c   (mac_skip_c),
      .mac_done     (mac_done),
      .col_valid    (col_valid),
      .col_ready    (col_ready),
      .col_kind     (col_kind),
      .col_digit    (col_digit),
      .col_dir      (col_dir),
      .col_in_base  (col_in_base),
      .col_out_base (col_out_base),
      .col_done     (col_done),
      .auto_valid   (auto_valid),
      .auto_ready   (auto_ready),
      .auto_src_slot(auto_src_slot),
      .auto_dst_slot(auto_dst_slot),
      .auto_p       (auto_p),
      .auto_done    (auto_done),
      .drained      (issue_drained),
      .ws_ready     (ws_ready)
  );

  assign cmd_ready  = state_reg == S_IDLE;
  assign cpl_valid  = state_reg == S_CPL;
  assign cpl_status = status_reg;
  assign set_sel    = set_reg;
  assign unit_abort = state_reg == S_ABORT;
  assign ntt_logn   = logn_reg;
  assign mac_logn   = logn_reg;
  assign col_logn   = logn_reg;
  assign auto_logn  = logn_reg;

endmodule
