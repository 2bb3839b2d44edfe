// Program order of sm_seq. One pass that touches a watched slot, or reads a
// watched workspace limb, is picked freely as it leaves the expander, and it
// must not be issued before every earlier pass it depends on has completed.
// The units, sm_dma and sm_cmd are free within their contracts.
module sm_seq_order_prop #(
    parameter LOGN_MAX = 12,
    parameter L_MAX = 2,
    parameter AXI_ADDR_W = 24,
    // watch a slot (1) or a workspace limb (0)
    parameter WATCH_SLOTS = 1,
    parameter ROTATION = 0
) (
    input clk,

    // sm_cmd
    input                  cmd_valid,
    input [           7:0] cmd_opcode,
    input [           2:0] cmd_set,
    input [AXI_ADDR_W-1:0] cmd_addr_a,
    input [AXI_ADDR_W-1:0] cmd_addr_b,
    input [AXI_ADDR_W-1:0] cmd_addr_key,
    input [AXI_ADDR_W-1:0] cmd_addr_out,
    input [          31:0] cmd_galois,
    input                  cpl_ready,
    input [          31:0] set_cfg,
    input [          31:0] set_t,
    input [          31:0] set_bases,
    input [          31:0] set_consts,
    input [AXI_ADDR_W-1:0] ws_base,
    input [          31:0] tbl_p,
    input [          31:0] tbl_mu,
    input [          31:0] tbl_psi,
    input [          31:0] tbl_psi_inv,
    input [          31:0] tbl_n_inv,
    input [          31:0] tbl_p_inv,
    input [          31:0] tbl_half_p,

    // sm_dma port 0, completions carry the slot of the transfer
    input       x_ready,
    input       x_rd_done,
    input [3:0] x_rd_done_slot,
    input       x_wr_done,
    input [3:0] x_wr_done_slot,

    // units
    input ntt_ready,
    input ntt_done,
    input mac_ready,
    input mac_done,
    input col_ready,
    input col_done,
    input auto_ready_free,
    input auto_done_free,

    // errors and idle flags
    input dma_err_valid,
    input dma_idle,
    input ntt_idle,
    input mac_idle,
    input col_idle,
    input auto_idle_free,

    // picks the watched pass among the candidates
    input pick
);

  localparam AW = AXI_ADDR_W;
  localparam NS = 10;
  localparam CW = 6;
  localparam OW = 3;

  // pass record units and MAC operations, as in the microprogram encoding
  localparam [2:0] UNIT_NTT = 3'd0;
  localparam [2:0] UNIT_MAC = 3'd1;
  localparam [2:0] UNIT_LOAD = 3'd2;
  localparam [2:0] UNIT_STORE = 3'd3;
  localparam [2:0] UNIT_COL = 3'd4;
  localparam [2:0] UNIT_AUTO = 3'd5;
  localparam [1:0] MAC_KEYIP = 2'd1;

  reg init_reg = 1'b0;
  reg rst_n_reg = 1'b0;

  always @(posedge clk) begin
    init_reg  <= 1'b1;
    rst_n_reg <= init_reg;
  end

  wire                cmd_ready;
  wire                cpl_valid;
  wire [         1:0] cpl_status;
  wire [         2:0] set_sel;
  wire [         4:0] tbl_entry;
  wire                x_valid;
  wire                x_write;
  wire [      AW-1:0] x_addr;
  wire [LOGN_MAX-3:0] x_words;
  wire [         3:0] x_slot;
  wire [LOGN_MAX-4:0] x_word;
  wire [         7:0] x_tag;
  wire                ntt_valid;
  wire [         3:0] ntt_slot;
  wire                ntt_inverse;
  wire [         4:0] ntt_logn;
  wire [        31:0] ntt_p;
  wire [        31:0] ntt_mu;
  wire [        31:0] ntt_root;
  wire [        31:0] ntt_n_inv;
  wire                mac_valid;
  wire [         1:0] mac_op;
  wire [       8*4-1:0] mac_slots;
  wire [         1:0] mac_ndig;
  wire                mac_acc_in;
  wire [         4:0] mac_logn;
  wire [        31:0] mac_p;
  wire [        31:0] mac_mu;
  wire [        31:0] mac_half_p;
  wire [        31:0] mac_p_inv;
  wire                col_valid;
  wire [         2:0] col_kind;
  wire [         2:0] col_digit;
  wire [        12:0] col_dir;
  wire [         4:0] col_logn;
  wire [      AW-1:0] col_in_base;
  wire [      AW-1:0] col_out_base;
  wire                unit_abort;
  wire                mac_skip_c;
  wire                auto_ready = (ROTATION != 0) && auto_ready_free;
  wire                auto_done = (ROTATION != 0) && auto_done_free;
  wire                auto_idle = (ROTATION == 0) || auto_idle_free;
  wire                auto_valid;
  wire [         3:0] auto_src_slot;
  wire [         3:0] auto_dst_slot;
  wire [         4:0] auto_logn;
  wire [        31:0] auto_p;
  wire [  LOGN_MAX:0] auto_h;

  sm_seq #(
      .LOGN_MAX  (LOGN_MAX),
      .L_MAX     (L_MAX),
      .AXI_ADDR_W(AW),
      .ROTATION  (ROTATION)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n_reg),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd_opcode   (cmd_opcode),
      .cmd_set      (cmd_set),
      .cmd_addr_a   (cmd_addr_a),
      .cmd_addr_b   (cmd_addr_b),
      .cmd_addr_key (cmd_addr_key),
      .cmd_addr_out (cmd_addr_out),
      .cmd_galois   (cmd_galois),
      .cpl_valid    (cpl_valid),
      .cpl_ready    (cpl_ready),
      .cpl_status   (cpl_status),
      .set_sel      (set_sel),
      .set_cfg      (set_cfg),
      .set_t        (set_t),
      .set_bases    (set_bases),
      .set_consts   (set_consts),
      .ws_base      (ws_base),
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
      .x_rd_done_tag({4'b0000, x_rd_done_slot}),
      .x_wr_done    (x_wr_done),
      .x_wr_done_tag({4'b1000, x_wr_done_slot}),
      .ntt_valid    (ntt_valid),
      .ntt_ready    (ntt_ready),
      .ntt_slot     (ntt_slot),
      .ntt_inverse  (ntt_inverse),
      .ntt_logn     (ntt_logn),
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
      .mac_logn     (mac_logn),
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
      .col_logn     (col_logn),
      .col_in_base  (col_in_base),
      .col_out_base (col_out_base),
      .col_done     (col_done),
      .auto_valid   (auto_valid),
      .auto_ready   (auto_ready),
      .auto_src_slot(auto_src_slot),
      .auto_dst_slot(auto_dst_slot),
      .auto_logn    (auto_logn),
      .auto_p       (auto_p),
      .auto_h       (auto_h),
      .auto_done    (auto_done),
      .auto_idle    (auto_idle),
      .dma_err_valid(dma_err_valid),
      .unit_abort   (unit_abort),
      .dma_idle     (dma_idle),
      .ntt_idle     (ntt_idle),
      .mac_idle     (mac_idle),
      .col_idle     (col_idle)
  );

  // program order: the pass records leaving the expander
  wire       pr_fire = u_dut.pr_valid && u_dut.pr_ready;
  wire [2:0] pr_unit = u_dut.pr_unit;
  wire [3:0] pr_slot = u_dut.pr_slot;
  wire [9:0] pr_rd_mask = u_dut.pr_rd_mask;
  wire [9:0] pr_wr_mask = u_dut.pr_wr_mask;
  wire [1:0] pr_mac_op = u_dut.pr_mac_op;
  wire       pr_mac_acc_in = u_dut.pr_mac_acc_in;
  wire [2:0] pr_col_kind = u_dut.pr_col_kind;
  wire       pr_ws0 = u_dut.pr_ws0;
  wire [7:0] pr_lo0 = u_dut.pr_lo0;
  wire [7:0] pr_hi0 = u_dut.pr_hi0;
  wire       pr_ws1 = u_dut.pr_ws1;
  wire [7:0] pr_lo1 = u_dut.pr_lo1;
  wire [7:0] pr_hi1 = u_dut.pr_hi1;

  // watched slot and limb, free and fixed for the whole run
  reg [3:0] watch_slot_reg;
  reg [7:0] watch_limb_reg;

  always @(posedge clk) begin
    watch_slot_reg <= watch_slot_reg;
    watch_limb_reg <= watch_limb_reg;
  end

  always @(*) begin
    assume (watch_slot_reg < NS);
  end

  wire ntt_fire = ntt_valid && ntt_ready;
  wire mac_fire = mac_valid && mac_ready;
  wire col_fire = col_valid && col_ready;
  wire auto_fire = auto_valid && auto_ready;
  wire x_fire = x_valid && x_ready;
  wire ld_fire = x_fire && !x_write;
  wire st_fire = x_fire && x_write;
  wire cmd_fire = cmd_valid && cmd_ready;
  wire restart = !rst_n_reg || cmd_fire;

  // passes are dropped once an abort is seen, the transfers in flight may
  // still complete until sm_dma reports idle
  reg dropped_reg;
  reg dma_quiet_reg;
  wire dma_closed = dropped_reg && dma_quiet_reg;

  // transfers in flight per slot
  reg [OW-1:0] ld_open_reg[0:NS-1];
  reg [OW-1:0] st_open_reg[0:NS-1];

  // unit streams: appended, issued and completed counts
  reg [CW-1:0] ntt_app_reg;
  reg [CW-1:0] ntt_iss_reg;
  reg [CW-1:0] ntt_cmp_reg;
  reg [CW-1:0] mac_app_reg;
  reg [CW-1:0] mac_iss_reg;
  reg [CW-1:0] mac_cmp_reg;
  reg [CW-1:0] col_app_reg;
  reg [CW-1:0] col_iss_reg;
  reg [CW-1:0] col_cmp_reg;
  reg [CW-1:0] ld_app_reg;
  reg [CW-1:0] ld_iss_reg;
  reg [CW-1:0] st_app_reg;
  reg [CW-1:0] st_iss_reg;
  reg [CW-1:0] auto_app_reg;
  reg [CW-1:0] auto_iss_reg;
  reg [CW-1:0] auto_cmp_reg;

  // transfers of the watched slot, and stores per slot, in tag order
  reg [CW-1:0] ldw_app_reg;
  reg [CW-1:0] ldw_cmp_reg;
  reg [CW-1:0] stw_app_reg;
  reg [CW-1:0] stw_cmp_reg;
  reg [CW-1:0] st_slot_app_reg[0:NS-1];
  reg [CW-1:0] st_slot_cmp_reg[0:NS-1];

  integer s;

  always @(posedge clk) begin
    if (restart) begin
      dropped_reg <= 1'b0;
      dma_quiet_reg <= 1'b0;
      ntt_app_reg <= {CW{1'b0}};
      ntt_iss_reg <= {CW{1'b0}};
      ntt_cmp_reg <= {CW{1'b0}};
      mac_app_reg <= {CW{1'b0}};
      mac_iss_reg <= {CW{1'b0}};
      mac_cmp_reg <= {CW{1'b0}};
      col_app_reg <= {CW{1'b0}};
      col_iss_reg <= {CW{1'b0}};
      col_cmp_reg <= {CW{1'b0}};
      ld_app_reg <= {CW{1'b0}};
      ld_iss_reg <= {CW{1'b0}};
      st_app_reg <= {CW{1'b0}};
      st_iss_reg <= {CW{1'b0}};
      auto_app_reg <= {CW{1'b0}};
      auto_iss_reg <= {CW{1'b0}};
      auto_cmp_reg <= {CW{1'b0}};
      ldw_app_reg <= {CW{1'b0}};
      ldw_cmp_reg <= {CW{1'b0}};
      stw_app_reg <= {CW{1'b0}};
      stw_cmp_reg <= {CW{1'b0}};
      for (s = 0; s < NS; s = s + 1) begin
        ld_open_reg[s] <= {OW{1'b0}};
        st_open_reg[s] <= {OW{1'b0}};
        st_slot_app_reg[s] <= {CW{1'b0}};
        st_slot_cmp_reg[s] <= {CW{1'b0}};
      end
    end else begin
      if (unit_abort) dropped_reg <= 1'b1;
      if (unit_abort && dma_idle) dma_quiet_reg <= 1'b1;
      if (pr_fire && pr_unit == UNIT_NTT) ntt_app_reg <= ntt_app_reg + 1'b1;
      if (pr_fire && pr_unit == UNIT_MAC) mac_app_reg <= mac_app_reg + 1'b1;
      if (pr_fire && pr_unit == UNIT_COL) col_app_reg <= col_app_reg + 1'b1;
      if (pr_fire && pr_unit == UNIT_LOAD) ld_app_reg <= ld_app_reg + 1'b1;
      if (pr_fire && pr_unit == UNIT_STORE) st_app_reg <= st_app_reg + 1'b1;
      if (pr_fire && pr_unit == UNIT_AUTO) auto_app_reg <= auto_app_reg + 1'b1;
      if (auto_fire) auto_iss_reg <= auto_iss_reg + 1'b1;
      if (auto_done) auto_cmp_reg <= auto_cmp_reg + 1'b1;
      if (ntt_fire) ntt_iss_reg <= ntt_iss_reg + 1'b1;
      if (mac_fire) mac_iss_reg <= mac_iss_reg + 1'b1;
      if (col_fire) col_iss_reg <= col_iss_reg + 1'b1;
      if (ld_fire) ld_iss_reg <= ld_iss_reg + 1'b1;
      if (st_fire) st_iss_reg <= st_iss_reg + 1'b1;
      if (ntt_done) ntt_cmp_reg <= ntt_cmp_reg + 1'b1;
      if (mac_done) mac_cmp_reg <= mac_cmp_reg + 1'b1;
      if (col_done) col_cmp_reg <= col_cmp_reg + 1'b1;
      if (pr_fire && pr_unit == UNIT_LOAD && pr_slot == watch_slot_reg) begin
        ldw_app_reg <= ldw_app_reg + 1'b1;
      end
      if (pr_fire && pr_unit == UNIT_STORE && pr_slot == watch_slot_reg) begin
        stw_app_reg <= stw_app_reg + 1'b1;
      end
      if (x_rd_done && x_rd_done_slot == watch_slot_reg) ldw_cmp_reg <= ldw_cmp_reg + 1'b1;
      if (x_wr_done && x_wr_done_slot == watch_slot_reg) stw_cmp_reg <= stw_cmp_reg + 1'b1;
      for (s = 0; s < NS; s = s + 1) begin
        ld_open_reg[s] <= ld_open_reg[s] + {{(OW - 1) {1'b0}}, ld_fire && x_slot == s} -
                          {{(OW - 1) {1'b0}}, x_rd_done && x_rd_done_slot == s};
        st_open_reg[s] <= st_open_reg[s] + {{(OW - 1) {1'b0}}, st_fire && x_slot == s} -
                          {{(OW - 1) {1'b0}}, x_wr_done && x_wr_done_slot == s};
        if (pr_fire && pr_unit == UNIT_STORE && pr_slot == s) begin
          st_slot_app_reg[s] <= st_slot_app_reg[s] + 1'b1;
        end
        if (x_wr_done && x_wr_done_slot == s) st_slot_cmp_reg[s] <= st_slot_cmp_reg[s] + 1'b1;
      end
    end
  end

  // unit contracts: a done only for an accepted pass not yet done, in order
  // per unit and per transfer tag, and none for a dropped pass
  always @(*) begin
    if (rst_n_reg) begin
      if (ntt_done) assume (!dropped_reg && ntt_cmp_reg != ntt_iss_reg);
      if (mac_done) assume (!dropped_reg && mac_cmp_reg != mac_iss_reg);
      if (col_done) assume (!dropped_reg && col_cmp_reg != col_iss_reg);
      if (auto_done) assume (!dropped_reg && auto_cmp_reg != auto_iss_reg);
      if (x_rd_done) begin
        assume (x_rd_done_slot < NS && !dma_closed);
        assume (ld_open_reg[x_rd_done_slot] != {OW{1'b0}});
      end
      if (x_wr_done) begin
        assume (x_wr_done_slot < NS && !dma_closed);
        assume (st_open_reg[x_wr_done_slot] != {OW{1'b0}});
      end
    end
  end

  // what a pass record does to the watched slot and limb
  wire rec_load = pr_unit == UNIT_LOAD;
  wire rec_store = pr_unit == UNIT_STORE;
  wire rec_col = pr_unit == UNIT_COL;
  wire rec_mac_reads_own = pr_unit == UNIT_MAC && (pr_mac_op != MAC_KEYIP || pr_mac_acc_in);
  wire rec_wr_slot = pr_wr_mask[watch_slot_reg];
  wire rec_rd_slot = pr_rd_mask[watch_slot_reg] ||
                     (rec_wr_slot && (pr_unit == UNIT_NTT || rec_mac_reads_own));
  wire limb_in0 = pr_ws0 && (rec_col ? (watch_limb_reg >= pr_lo0 && watch_limb_reg < pr_hi0) :
                                       watch_limb_reg == pr_lo0);
  wire limb_in1 = pr_ws1 && watch_limb_reg >= pr_lo1 && watch_limb_reg < pr_hi1;
  wire rec_rd_limb = (rec_load || rec_col) && limb_in0;
  wire rec_wr_limb = (rec_store && limb_in0) || (rec_col && limb_in1);

  reg [CW-1:0] rec_index;
  always @(*) begin
    case (pr_unit)
      UNIT_NTT: rec_index = ntt_app_reg;
      UNIT_MAC: rec_index = mac_app_reg;
      UNIT_COL: rec_index = col_app_reg;
      UNIT_LOAD: rec_index = ld_app_reg;
      UNIT_AUTO: rec_index = auto_app_reg;
      default: rec_index = st_app_reg;
    endcase
  end

  // the watched pass
  wire candidate = WATCH_SLOTS != 0 ? (rec_rd_slot || rec_wr_slot) : rec_rd_limb;
  reg picked_reg;
  reg w_issued_reg;
  reg [2:0] w_unit_reg;
  reg [CW-1:0] w_index_reg;
  reg [3:0] w_slot_reg;
  reg [2:0] w_kind_reg;
  reg w_rd_reg;
  reg w_wr_reg;
  reg w_issue;
  wire take = pr_fire && candidate && pick && !picked_reg;
  wire earlier = !picked_reg && !take;

  // last earlier writer and last earlier pass of any kind on the watched
  // slot per stream, and the last earlier writer of the watched limb
  reg nw_valid_reg;
  reg [CW-1:0] nw_index_reg;
  reg mw_valid_reg;
  reg [CW-1:0] mw_index_reg;
  reg ma_valid_reg;
  reg [CW-1:0] ma_index_reg;
  reg lw_valid_reg;
  reg [CW-1:0] lw_index_reg;
  reg sa_valid_reg;
  reg [CW-1:0] sa_index_reg;
  reg cw_valid_reg;
  reg [CW-1:0] cw_index_reg;
  reg aw_valid_reg;
  reg [CW-1:0] aw_index_reg;
  reg aa_valid_reg;
  reg [CW-1:0] aa_index_reg;
  reg sw_valid_reg[0:NS-1];
  reg [CW-1:0] sw_index_reg[0:NS-1];

  always @(posedge clk) begin
    if (restart) begin
      picked_reg <= 1'b0;
      w_issued_reg <= 1'b0;
      nw_valid_reg <= 1'b0;
      mw_valid_reg <= 1'b0;
      ma_valid_reg <= 1'b0;
      lw_valid_reg <= 1'b0;
      sa_valid_reg <= 1'b0;
      cw_valid_reg <= 1'b0;
      aw_valid_reg <= 1'b0;
      aa_valid_reg <= 1'b0;
      for (s = 0; s < NS; s = s + 1) begin
        sw_valid_reg[s] <= 1'b0;
      end
    end else begin
      if (take) begin
        picked_reg <= 1'b1;
        w_unit_reg <= pr_unit;
        w_index_reg <= rec_index;
        w_slot_reg <= pr_slot;
        w_kind_reg <= pr_unit == UNIT_MAC ? {1'b0, pr_mac_op} : pr_col_kind;
        w_rd_reg <= WATCH_SLOTS != 0 ? rec_rd_slot : rec_rd_limb;
        w_wr_reg <= WATCH_SLOTS != 0 ? rec_wr_slot : 1'b0;
      end
      if (pr_fire && earlier) begin
        if (pr_unit == UNIT_NTT && rec_wr_slot) begin
          nw_valid_reg <= 1'b1;
          nw_index_reg <= ntt_app_reg;
        end
        if (pr_unit == UNIT_MAC && rec_wr_slot) begin
          mw_valid_reg <= 1'b1;
          mw_index_reg <= mac_app_reg;
        end
        if (pr_unit == UNIT_MAC && (rec_wr_slot || rec_rd_slot)) begin
          ma_valid_reg <= 1'b1;
          ma_index_reg <= mac_app_reg;
        end
        if (rec_load && rec_wr_slot) begin
          lw_valid_reg <= 1'b1;
          lw_index_reg <= ldw_app_reg;
        end
        if (rec_store && rec_rd_slot) begin
          sa_valid_reg <= 1'b1;
          sa_index_reg <= stw_app_reg;
        end
        if (rec_col && rec_wr_limb) begin
          cw_valid_reg <= 1'b1;
          cw_index_reg <= col_app_reg;
        end
        if (pr_unit == UNIT_AUTO && rec_wr_slot) begin
          aw_valid_reg <= 1'b1;
          aw_index_reg <= auto_app_reg;
        end
        if (pr_unit == UNIT_AUTO && (rec_wr_slot || rec_rd_slot)) begin
          aa_valid_reg <= 1'b1;
          aa_index_reg <= auto_app_reg;
        end
        for (s = 0; s < NS; s = s + 1) begin
          if (rec_store && rec_wr_limb && pr_slot == s) begin
            sw_valid_reg[s] <= 1'b1;
            sw_index_reg[s] <= st_slot_app_reg[s];
          end
        end
      end
      if (w_issue) begin
        w_issued_reg <= 1'b1;
      end
    end
  end

  // issue of the watched pass
  always @(*) begin
    case (w_unit_reg)
      UNIT_NTT: w_issue = ntt_fire && ntt_iss_reg == w_index_reg;
      UNIT_MAC: w_issue = mac_fire && mac_iss_reg == w_index_reg;
      UNIT_COL: w_issue = col_fire && col_iss_reg == w_index_reg;
      UNIT_LOAD: w_issue = ld_fire && ld_iss_reg == w_index_reg;
      UNIT_AUTO: w_issue = auto_fire && auto_iss_reg == w_index_reg;
      default: w_issue = st_fire && st_iss_reg == w_index_reg;
    endcase
    w_issue = w_issue && picked_reg && !w_issued_reg;
  end

  reg w_same;
  always @(*) begin
    case (w_unit_reg)
      UNIT_NTT: w_same = ntt_slot == w_slot_reg;
      UNIT_MAC: w_same = mac_op == w_kind_reg[1:0];
      UNIT_COL: w_same = col_kind == w_kind_reg;
      UNIT_AUTO: w_same = auto_dst_slot == w_slot_reg;
      default: w_same = x_slot == w_slot_reg;
    endcase
  end

  // open dependencies at the issue of the watched pass
  wire ntt_writer_open = nw_valid_reg && ntt_cmp_reg <= nw_index_reg;
  wire mac_writer_open = mw_valid_reg && mac_cmp_reg <= mw_index_reg;
  wire mac_any_open = ma_valid_reg && mac_cmp_reg <= ma_index_reg;
  wire load_writer_open = lw_valid_reg && ldw_cmp_reg <= lw_index_reg;
  wire store_reader_open = sa_valid_reg && stw_cmp_reg <= sa_index_reg;
  wire auto_writer_open = aw_valid_reg && auto_cmp_reg <= aw_index_reg;
  wire auto_any_open = aa_valid_reg && auto_cmp_reg <= aa_index_reg;
  wire slot_source = nw_valid_reg || mw_valid_reg || lw_valid_reg || aw_valid_reg;
  reg store_writer_open;
  reg store_source;
  always @(*) begin
    store_writer_open = 1'b0;
    store_source = 1'b0;
    for (s = 0; s < NS; s = s + 1) begin
      if (sw_valid_reg[s] && st_slot_cmp_reg[s] <= sw_index_reg[s]) store_writer_open = 1'b1;
      if (sw_valid_reg[s]) store_source = 1'b1;
    end
  end
  wire col_writer_open = cw_valid_reg && col_cmp_reg <= cw_index_reg;
  wire limb_source = cw_valid_reg || store_source;

  always @(*) begin
    if (rst_n_reg) begin
      // no pass issued beyond what the program has appended
      if (ntt_fire) assert (ntt_iss_reg != ntt_app_reg);
      if (mac_fire) assert (mac_iss_reg != mac_app_reg);
      if (col_fire) assert (col_iss_reg != col_app_reg);
      if (ld_fire) assert (ld_iss_reg != ld_app_reg);
      if (st_fire) assert (st_iss_reg != st_app_reg);
      if (auto_fire) assert (auto_iss_reg != auto_app_reg);

      if (w_issue) begin
        // the issued pass is the watched one
        assert (w_same);
        if (WATCH_SLOTS != 0) begin
          // reads after every earlier writer, writes after every earlier access
          if (w_rd_reg) begin
            assert (!ntt_writer_open && !mac_writer_open && !load_writer_open);
            assert (!auto_writer_open);
            assert (slot_source);
          end
          if (w_wr_reg) begin
            assert (!ntt_writer_open && !mac_any_open && !load_writer_open);
            assert (!store_reader_open && !auto_any_open);
          end
        end else begin
          // a limb is read after every earlier writer has its write response
          assert (!col_writer_open && !store_writer_open);
          assert (limb_source);
        end
      end
    end
  end

  // reachability
  always @(*) begin
    if (rst_n_reg) begin
      cover (w_issue && w_unit_reg == UNIT_MAC);
      cover (w_issue && w_unit_reg == UNIT_STORE);
      cover (w_issue && w_unit_reg == UNIT_LOAD && WATCH_SLOTS == 0);
      cover (w_issue && w_unit_reg == UNIT_AUTO);
    end
  end

endmodule
