// Pass issue. Pass records from the expander are appended to the queue of
// their unit (NTT, MAC, LOAD, STORE, column) with a copy of the scoreboard
// counts of their slots. Each queue offers its head once the slot counts and
// the workspace ready bits allow it. NTT and MAC heads fetch their prime
// constants through table port A when they load. LOAD and STORE heads go out
// through sm_seq_xfer, and sm_seq_retire counts the completions. The rotation
// build adds a queue of automorphism passes for sm_auto.
module sm_seq_issue #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40,
    parameter ROTATION = 0
) (
    input        clk,
    input        rst_n,
    input        clear,
    input        flush,
    input        run,
    input        track,
    input [ 4:0] logn,
    input [12:0] dir,

    // pass records
    input                   pr_valid,
    output                  pr_ready,
    input  [           2:0] pr_unit,
    input  [           3:0] pr_slot,
    input                   pr_inverse,
    input  [           4:0] pr_entry,
    input  [           1:0] pr_mac_op,
    input  [          31:0] pr_mac_slots,
    input  [           1:0] pr_mac_ndig,
    input                   pr_mac_acc_in,
    input  [           9:0] pr_rd_mask,
    input  [           9:0] pr_wr_mask,
    input  [           2:0] pr_col_kind,
    input  [           2:0] pr_col_digit,
    input  [AXI_ADDR_W-1:0] pr_addr0,
    input  [AXI_ADDR_W-1:0] pr_addr1,
    input                   pr_ws0,
    input  [           7:0] pr_lo0,
    input  [           7:0] pr_hi0,
    input                   pr_ws1,
    input  [           7:0] pr_lo1,
    input  [           7:0] pr_hi1,

    // prime table port A
    output [ 4:0] tbl_entry,
    input  [31:0] tbl_p,
    input  [31:0] tbl_mu,
    input  [31:0] tbl_psi,
    input  [31:0] tbl_psi_inv,
    input  [31:0] tbl_n_inv,
    input  [31:0] tbl_p_inv,
    input  [31:0] tbl_half_p,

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

    // NTT passes
    output        ntt_valid,
    input         ntt_ready,
    output [ 3:0] ntt_slot,
    output        ntt_inverse,
    output [31:0] ntt_p,
    output [31:0] ntt_mu,
    output [31:0] ntt_root,
    output [31:0] ntt_n_inv,
    input         ntt_done,

    // MAC passes
    output        mac_valid,
    input         mac_ready,
    output [ 1:0] mac_op,
    output [31:0] mac_slots,
    output [ 1:0] mac_ndig,
    output        mac_acc_in,
    output [31:0] mac_p,
    output [31:0] mac_mu,
    output [31:0] mac_half_p,
    output [31:0] mac_p_inv,
    output        mac_skip_c,
    input         mac_done,

    // column passes
    output                  col_valid,
    input                   col_ready,
    output [           2:0] col_kind,
    output [           2:0] col_digit,
    output [          12:0] col_dir,
    output [AXI_ADDR_W-1:0] col_in_base,
    output [AXI_ADDR_W-1:0] col_out_base,
    input                   col_done,

    // automorphism passes
    output        auto_valid,
    input         auto_ready,
    output [ 3:0] auto_src_slot,
    output [ 3:0] auto_dst_slot,
    output [31:0] auto_p,
    input         auto_done,

    output         drained,
    output [255:0] ws_ready
);

  // The shared definitions carry constants and helpers this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  `include "seq/sm_seq_uop.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = AXI_ADDR_W;
  localparam NS = DATA_SLOTS;
  localparam CW = SB_W;

  // queue entry layouts
  localparam N_SLOT = 0;
  localparam N_INV = 4;
  localparam N_ENTRY = 5;
  localparam N_RECW = 10;
  localparam N_RECR = N_RECW + CW;
  localparam NTT_W = N_RECR + CW;

  localparam M_OP = 0;
  localparam M_SLOTS = 2;
  localparam M_NDIG = 34;
  localparam M_ACC = 36;
  localparam M_ENTRY = 37;
  localparam M_RD = 42;
  localparam M_WR = M_RD + NS;
  localparam M_RECW = M_WR + NS;
  localparam M_RECR = M_RECW + NS * CW;
  localparam MAC_W = M_RECR + NS * CW;

  localparam X_SLOT = 0;
  localparam X_ADDR = 4;
  localparam X_WS = X_ADDR + AW;
  localparam X_LIMB = X_WS + 1;
  localparam X_RECW = X_LIMB + LIMB_W;
  localparam X_RECR = X_RECW + CW;
  localparam LD_W = X_RECR + CW;
  localparam ST_W = X_RECR;

  localparam C_KIND = 0;
  localparam C_DIGIT = 3;
  localparam C_IN = 6;
  localparam C_OUT = C_IN + AW;
  localparam C_WS0 = C_OUT + AW;
  localparam C_LO0 = C_WS0 + 1;
  localparam C_HI0 = C_LO0 + LIMB_W;
  localparam C_WS1 = C_HI0 + LIMB_W;
  localparam C_LO1 = C_WS1 + 1;
  localparam C_HI1 = C_LO1 + LIMB_W;
  localparam COL_W = C_HI1 + LIMB_W;

  localparam A_SRC = 0;
  localparam A_DST = 4;
  localparam A_ENTRY = 8;
  localparam A_RECS = 13;
  localparam A_RECW = A_RECS + CW;
  localparam A_RECR = A_RECW + CW;
  localparam AUTO_W = A_RECR + CW;

  // scoreboard
  wire [NS*CW-1:0] wr_app;
  wire [NS*CW-1:0] rd_app;
  wire [NS*CW-1:0] wr_cmp;
  wire [NS*CW-1:0] rd_cmp;
  wire [ NS*2-1:0] done_wr;
  wire [ NS*2-1:0] done_rd;

  function [CW-1:0] f_count;
    input [NS*CW-1:0] bus;
    input [3:0] slot;
    integer s;
    begin
      f_count = {CW{1'b0}};
      for (s = 0; s < NS; s = s + 1) begin
        if (slot == s[3:0]) begin
          f_count = bus[s*CW+:CW];
        end
      end
    end
  endfunction

  // append
  wire to_ntt = pr_unit == UNIT_NTT;
  wire to_mac = pr_unit == UNIT_MAC;
  wire to_ld = pr_unit == UNIT_LOAD;
  wire to_st = pr_unit == UNIT_STORE;
  wire to_col = pr_unit == UNIT_COL;
  wire to_auto = (ROTATION != 0) && (pr_unit == UNIT_AUTO);
  wire ntt_in_ready;
  wire mac_in_ready;
  wire ld_in_ready;
  wire st_in_ready;
  wire col_in_ready;
  wire auto_in_ready;
  wire auto_head_load;
  wire [4:0] auto_next_entry;

  assign pr_ready = (to_ntt && ntt_in_ready) || (to_mac && mac_in_ready) ||
                    (to_ld && ld_in_ready) || (to_st && st_in_ready) ||
                    (to_col && col_in_ready) || (to_auto && auto_in_ready);
  wire append = pr_valid && pr_ready;

  wire [CW-1:0] rec_w = f_count(wr_app, pr_slot);
  wire [CW-1:0] rec_r = f_count(rd_app, pr_slot);

  wire [NTT_W-1:0] ntt_in = {rec_r, rec_w, pr_entry, pr_inverse, pr_slot};
  wire [MAC_W-1:0] mac_in = {
    rd_app,
    wr_app,
    pr_wr_mask,
    pr_rd_mask,
    pr_entry,
    pr_mac_acc_in,
    pr_mac_ndig,
    pr_mac_slots,
    pr_mac_op
  };
  wire [LD_W-1:0] ld_in = {rec_r, rec_w, pr_lo0, pr_ws0, pr_addr0, pr_slot};
  wire [ST_W-1:0] st_in = {rec_w, pr_lo0, pr_ws0, pr_addr0, pr_slot};
  wire [COL_W-1:0] col_in = {
    pr_hi1, pr_lo1, pr_ws1, pr_hi0, pr_lo0, pr_ws0, pr_addr1, pr_addr0, pr_col_digit, pr_col_kind
  };

  // an automorphism record carries its source slot in the first nibble
  wire [3:0] pr_auto_src = pr_mac_slots[3:0];
  wire [AUTO_W-1:0] auto_in = {
    rec_r, rec_w, f_count(wr_app, pr_auto_src), pr_entry, pr_slot, pr_auto_src
  };

  sm_seq_sb #(
      .SLOTS_USED(NS),
      .CNT_BITS  (CW)
  ) u_sb (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear || flush),
      .app_valid  (append),
      .app_rd_mask(pr_rd_mask),
      .app_wr_mask(pr_wr_mask),
      .done_wr    (done_wr),
      .done_rd    (done_rd),
      .wr_app     (wr_app),
      .rd_app     (rd_app),
      .wr_cmp     (wr_cmp),
      .rd_cmp     (rd_cmp)
  );

  // in-flight passes
  wire ntt_fl_ready;
  wire mac_fl_ready;
  wire col_fl_ready;

  // queues
  wire [NTT_W-1:0] ntt_next;
  wire ntt_head_load;
  wire ntt_head_valid;
  wire [NTT_W-1:0] ntt_head;
  reg ntt_ok;
  wire ntt_empty;
  wire [MAC_W-1:0] mac_next;
  wire mac_head_load;
  wire mac_head_valid;
  wire [MAC_W-1:0] mac_head;
  reg mac_ok;
  wire mac_empty;
  wire [LD_W-1:0] ld_next;
  wire ld_head_valid;
  wire [LD_W-1:0] ld_head;
  wire ld_ok;
  wire ld_valid;
  wire ld_take;
  wire ld_empty;
  wire [ST_W-1:0] st_next;
  wire st_head_valid;
  wire [ST_W-1:0] st_head;
  wire st_ok;
  wire st_valid;
  wire st_take;
  wire st_empty;
  wire [COL_W-1:0] col_next;
  wire col_head_valid;
  wire [COL_W-1:0] col_head;
  wire col_ok;
  wire col_empty;

  // unused outputs of the queues that need no table port
  wire unused_ld_load;
  wire unused_st_load;
  wire unused_col_load;
  wire             unused_heads = ld_head_valid || st_head_valid || col_head_valid ||
                                  ntt_head_valid || mac_head_valid ||
                                  (|ld_next) || (|st_next) || (|col_next) ||
                                  (|ntt_next[NTT_W-1:N_ENTRY+5]) || (|ntt_next[N_ENTRY-1:0]) ||
                                  (|mac_next[MAC_W-1:M_ENTRY+5]) || (|mac_next[M_ENTRY-1:0]);

  sm_seq_queue #(
      .WIDTH     (NTT_W),
      .DEPTH_LOG2(3)
  ) u_ntt_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (pr_valid && to_ntt),
      .in_ready  (ntt_in_ready),
      .in_data   (ntt_in),
      .next_data (ntt_next),
      .load_en   (1'b1),
      .head_load (ntt_head_load),
      .head_valid(ntt_head_valid),
      .head_data (ntt_head),
      .head_ok   (ntt_ok),
      .enable    (run && ntt_fl_ready),
      .out_valid (ntt_valid),
      .out_ready (ntt_ready),
      .empty     (ntt_empty)
  );

  sm_seq_queue #(
      .WIDTH     (MAC_W),
      .DEPTH_LOG2(2)
  ) u_mac_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (pr_valid && to_mac),
      .in_ready  (mac_in_ready),
      .in_data   (mac_in),
      .next_data (mac_next),
      .load_en   (!ntt_head_load),
      .head_load (mac_head_load),
      .head_valid(mac_head_valid),
      .head_data (mac_head),
      .head_ok   (mac_ok),
      .enable    (run && mac_fl_ready),
      .out_valid (mac_valid),
      .out_ready (mac_ready),
      .empty     (mac_empty)
  );

  sm_seq_queue #(
      .WIDTH     (LD_W),
      .DEPTH_LOG2(3)
  ) u_ld_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (pr_valid && to_ld),
      .in_ready  (ld_in_ready),
      .in_data   (ld_in),
      .next_data (ld_next),
      .load_en   (1'b1),
      .head_load (unused_ld_load),
      .head_valid(ld_head_valid),
      .head_data (ld_head),
      .head_ok   (ld_ok),
      .enable    (run),
      .out_valid (ld_valid),
      .out_ready (ld_take),
      .empty     (ld_empty)
  );

  sm_seq_queue #(
      .WIDTH     (ST_W),
      .DEPTH_LOG2(3)
  ) u_st_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (pr_valid && to_st),
      .in_ready  (st_in_ready),
      .in_data   (st_in),
      .next_data (st_next),
      .load_en   (1'b1),
      .head_load (unused_st_load),
      .head_valid(st_head_valid),
      .head_data (st_head),
      .head_ok   (st_ok),
      .enable    (run),
      .out_valid (st_valid),
      .out_ready (st_take),
      .empty     (st_empty)
  );

  sm_seq_queue #(
      .WIDTH     (COL_W),
      .DEPTH_LOG2(2)
  ) u_col_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (pr_valid && to_col),
      .in_ready  (col_in_ready),
      .in_data   (col_in),
      .next_data (col_next),
      .load_en   (1'b1),
      .head_load (unused_col_load),
      .head_valid(col_head_valid),
      .head_data (col_head),
      .head_ok   (col_ok),
      .enable    (run && col_fl_ready),
      .out_valid (col_valid),
      .out_ready (col_ready),
      .empty     (col_empty)
  );

  // dependency tests of the heads
  wire [3:0] ntt_h_slot = ntt_head[N_SLOT+:4];
  always @(*) begin
    ntt_ok = (f_count(wr_cmp, ntt_h_slot) == ntt_head[N_RECW+:CW]) &&
        (f_count(rd_cmp, ntt_h_slot) == ntt_head[N_RECR+:CW]);
  end

  integer slot_i;
  always @(*) begin
    mac_ok = 1'b1;
    for (slot_i = 0; slot_i < NS; slot_i = slot_i + 1) begin
      if (mac_head[M_RD+slot_i] || mac_head[M_WR+slot_i]) begin
        if (wr_cmp[slot_i*CW+:CW] != mac_head[M_RECW+slot_i*CW+:CW]) begin
          mac_ok = 1'b0;
        end
        if (mac_head[M_WR+slot_i] && (rd_cmp[slot_i*CW+:CW] != mac_head[M_RECR+slot_i*CW+:CW])) begin
          mac_ok = 1'b0;
        end
      end
    end
  end

  wire       ready_one_ok;
  wire       ready_range_ok;
  wire [3:0] ld_h_slot = ld_head[X_SLOT+:4];
  wire [3:0] st_h_slot = st_head[X_SLOT+:4];

  assign ld_ok = (!ld_head[X_WS] || ready_one_ok) && (f_count(
      wr_cmp, ld_h_slot
  ) == ld_head[X_RECW+:CW]) && (f_count(
      rd_cmp, ld_h_slot
  ) == ld_head[X_RECR+:CW]);
  assign st_ok = f_count(wr_cmp, st_h_slot) == st_head[X_RECW+:CW];
  assign col_ok = !col_head[C_WS0] || ready_range_ok;

  // prime constants of NTT and MAC heads, one cycle after the entry
  reg        ntt_cap_reg;
  reg        mac_cap_reg;
  reg [31:0] ntt_p_reg;
  reg [31:0] ntt_mu_reg;
  reg [31:0] ntt_root_reg;
  reg [31:0] ntt_n_inv_reg;
  reg [31:0] mac_p_reg;
  reg [31:0] mac_mu_reg;
  reg [31:0] mac_half_p_reg;
  reg [31:0] mac_p_inv_reg;

  assign tbl_entry = ntt_head_load ? ntt_next[N_ENTRY+:5] :
                     auto_head_load ? auto_next_entry : mac_next[M_ENTRY+:5];

  always @(posedge clk) begin
    if (!rst_n) begin
      ntt_cap_reg <= 1'b0;
      mac_cap_reg <= 1'b0;
    end else begin
      ntt_cap_reg <= ntt_head_load;
      mac_cap_reg <= mac_head_load;
    end
  end

  always @(posedge clk) begin
    if (ntt_cap_reg) begin
      ntt_p_reg     <= tbl_p;
      ntt_mu_reg    <= tbl_mu;
      ntt_root_reg  <= ntt_head[N_INV] ? tbl_psi_inv : tbl_psi;
      ntt_n_inv_reg <= tbl_n_inv;
    end
    if (mac_cap_reg) begin
      mac_p_reg      <= tbl_p;
      mac_mu_reg     <= tbl_mu;
      mac_half_p_reg <= tbl_half_p;
      mac_p_inv_reg  <= tbl_p_inv;
    end
  end

  assign ntt_slot     = ntt_h_slot;
  assign ntt_inverse  = ntt_head[N_INV];
  assign ntt_p        = ntt_p_reg;
  assign ntt_mu       = ntt_mu_reg;
  assign ntt_root     = ntt_root_reg;
  assign ntt_n_inv    = ntt_n_inv_reg;

  assign mac_op       = mac_head[M_OP+:2];
  assign mac_slots    = mac_head[M_SLOTS+:32];
  assign mac_ndig     = mac_head[M_NDIG+:2];
  assign mac_acc_in   = mac_head[M_ACC];
  assign mac_p        = mac_p_reg;
  assign mac_mu       = mac_mu_reg;
  assign mac_half_p   = mac_half_p_reg;
  assign mac_p_inv    = mac_p_inv_reg;

  assign col_kind     = col_head[C_KIND+:3];
  assign col_digit    = col_head[C_DIGIT+:3];
  assign col_dir      = dir;
  assign col_in_base  = col_head[C_IN+:AW];
  assign col_out_base = col_head[C_OUT+:AW];

  // A FINISH that does not read its c' slot adds zero instead (acc1 of a rotation).
  wire [NS-1:0] mac_rd_slots = mac_head[M_RD+:NS];
  wire [3:0] mac_c_slot = mac_head[M_SLOTS+8+:4];

  assign mac_skip_c = (ROTATION != 0) && (mac_head[M_OP+:2] == MAC_FINISH) &&
                      !mac_rd_slots[mac_c_slot];

  // LOAD and STORE on sm_dma port 0, always whole limbs
  localparam [LOGN_MAX-3:0] WORDS_MIN = 1 << (LOGN_MIN - 3);

  assign x_words = WORDS_MIN << (logn - 5'd12);
  assign x_word  = {(LOGN_MAX - 3) {1'b0}};

  wire [NS-1:0] ld_back;
  wire [NS-1:0] st_back;
  wire ws_set;
  wire [LIMB_W-1:0] ws_set_limb;
  wire xfer_busy;

  sm_seq_xfer #(
      .AXI_ADDR_W(AXI_ADDR_W),
      .SLOTS     (NS),
      .LIMB_BITS (LIMB_W)
  ) u_xfer (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .run          (run),
      .track        (track),
      .ld_valid     (ld_valid),
      .ld_take      (ld_take),
      .ld_slot      (ld_h_slot),
      .ld_addr      (ld_head[X_ADDR+:AW]),
      .st_valid     (st_valid),
      .st_take      (st_take),
      .st_slot      (st_h_slot),
      .st_addr      (st_head[X_ADDR+:AW]),
      .st_ws        (st_head[X_WS]),
      .st_limb      (st_head[X_LIMB+:LIMB_W]),
      .x_valid      (x_valid),
      .x_ready      (x_ready),
      .x_write      (x_write),
      .x_addr       (x_addr),
      .x_slot       (x_slot),
      .x_tag        (x_tag),
      .x_rd_done    (x_rd_done),
      .x_rd_done_tag(x_rd_done_tag),
      .x_wr_done    (x_wr_done),
      .x_wr_done_tag(x_wr_done_tag),
      .ld_back      (ld_back),
      .st_back      (st_back),
      .ws_set       (ws_set),
      .ws_set_limb  (ws_set_limb),
      .busy         (xfer_busy)
  );

  // automorphism queue, after NTT and MAC on the table port
  wire auto_fl_ready;
  wire auto_empty;

  generate
    if (ROTATION != 0) begin : g_auto
      wire [AUTO_W-1:0] auto_next;
      wire auto_head_valid;
      wire [AUTO_W-1:0] auto_head;
      wire auto_ok;
      reg auto_cap_reg;
      reg [31:0] auto_p_reg;

      sm_seq_queue #(
          .WIDTH     (AUTO_W),
          .DEPTH_LOG2(2)
      ) u_auto_q (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (flush),
          .in_valid  (pr_valid && to_auto),
          .in_ready  (auto_in_ready),
          .in_data   (auto_in),
          .next_data (auto_next),
          .load_en   (!ntt_head_load && !mac_head_load),
          .head_load (auto_head_load),
          .head_valid(auto_head_valid),
          .head_data (auto_head),
          .head_ok   (auto_ok),
          .enable    (run && auto_fl_ready),
          .out_valid (auto_valid),
          .out_ready (auto_ready),
          .empty     (auto_empty)
      );

      assign auto_src_slot = auto_head[A_SRC+:4];
      assign auto_dst_slot = auto_head[A_DST+:4];
      wire [CW-1:0] src_writers = f_count(wr_cmp, auto_src_slot);
      wire [CW-1:0] dst_writers = f_count(wr_cmp, auto_dst_slot);
      wire [CW-1:0] dst_readers = f_count(rd_cmp, auto_dst_slot);

      assign auto_ok = (src_writers == auto_head[A_RECS+:CW]) &&
          (dst_writers == auto_head[A_RECW+:CW]) && (dst_readers == auto_head[A_RECR+:CW]);
      assign auto_next_entry = auto_next[A_ENTRY+:5];

      always @(posedge clk) begin
        if (!rst_n) begin
          auto_cap_reg <= 1'b0;
        end else begin
          auto_cap_reg <= auto_head_load;
        end
      end

      always @(posedge clk) begin
        if (auto_cap_reg) begin
          auto_p_reg <= tbl_p;
        end
      end

      assign auto_p = auto_p_reg;

      wire unused_auto_next = auto_head_valid || (|auto_next[AUTO_W-1:A_ENTRY+5]) ||
                              (|auto_next[A_ENTRY-1:0]) || (|auto_head[A_ENTRY+:5]);
    end else begin : g_no_auto
      assign auto_in_ready   = 1'b0;
      assign auto_head_load  = 1'b0;
      assign auto_next_entry = 5'd0;
      assign auto_valid      = 1'b0;
      assign auto_src_slot   = 4'd0;
      assign auto_dst_slot   = 4'd0;
      assign auto_p          = 32'd0;
      assign auto_empty      = 1'b1;
      wire unused_auto = auto_ready || auto_done || (|auto_in) || auto_fl_ready;
    end
  endgenerate

  // retirement of accepted passes
  wire ws_set_range;
  wire [LIMB_W-1:0] ws_set_lo;
  wire [LIMB_W-1:0] ws_set_hi;
  wire retire_busy;

  sm_seq_retire #(
      .SLOTS    (NS),
      .LIMB_BITS(LIMB_W),
      .ROTATION (ROTATION)
  ) u_retire (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .track        (track),
      .ntt_fire     (ntt_valid && ntt_ready),
      .ntt_slot     (ntt_h_slot),
      .ntt_fl_ready (ntt_fl_ready),
      .mac_fire     (mac_valid && mac_ready),
      .mac_rd_mask  (mac_head[M_RD+:NS]),
      .mac_wr_mask  (mac_head[M_WR+:NS]),
      .mac_fl_ready (mac_fl_ready),
      .col_fire     (col_valid && col_ready),
      .col_ws       (col_head[C_WS1]),
      .col_lo       (col_head[C_LO1+:LIMB_W]),
      .col_hi       (col_head[C_HI1+:LIMB_W]),
      .col_fl_ready (col_fl_ready),
      .auto_fire    (auto_valid && auto_ready),
      .auto_src     (auto_src_slot),
      .auto_dst     (auto_dst_slot),
      .auto_fl_ready(auto_fl_ready),
      .ntt_done     (ntt_done),
      .mac_done     (mac_done),
      .col_done     (col_done),
      .auto_done    (auto_done),
      .ld_back      (ld_back),
      .st_back      (st_back),
      .done_wr      (done_wr),
      .done_rd      (done_rd),
      .ws_set_range (ws_set_range),
      .ws_set_lo    (ws_set_lo),
      .ws_set_hi    (ws_set_hi),
      .busy         (retire_busy)
  );

  // workspace ready bits
  sm_seq_ready #(
      .LIMBS    (WS_LIMBS),
      .LIMB_BITS(LIMB_W)
  ) u_ready (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear || flush),
      .set_one      (ws_set),
      .set_one_limb (ws_set_limb),
      .set_range    (ws_set_range),
      .set_lo       (ws_set_lo),
      .set_hi       (ws_set_hi),
      .test_one_limb(ld_head[X_LIMB+:LIMB_W]),
      .test_one_ok  (ready_one_ok),
      .test_lo      (col_head[C_LO0+:LIMB_W]),
      .test_hi      (col_head[C_HI0+:LIMB_W]),
      .test_range_ok(ready_range_ok),
      .ready        (ws_ready)
  );

  assign drained = ntt_empty && mac_empty && ld_empty && st_empty && col_empty && auto_empty &&
                   !retire_busy && !xfer_busy;

endmodule
