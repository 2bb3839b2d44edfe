// Bound checker of sm_seq. Handshake rules, the abort protocol, command
// accounting, and two data-flow properties kept from the ports alone: a slot
// is never accessed against a running writer, and a workspace limb is read
// only after every write to it has finished. In the rotation build every
// input limb has been read before the first output write.
module sm_seq_chk #(
    parameter LOGN_MAX   = 14,
    parameter AXI_ADDR_W = 40,
    parameter ROTATION   = 0
) (
    input clk,
    input rst_n,

    input       cmd_valid,
    input       cmd_ready,
    input       cpl_valid,
    input       cpl_ready,
    input [1:0] cpl_status,

    input                  x_valid,
    input                  x_ready,
    input                  x_write,
    input [AXI_ADDR_W-1:0] x_addr,
    input [  LOGN_MAX-3:0] x_words,
    input [           3:0] x_slot,
    input [  LOGN_MAX-4:0] x_word,
    input [           7:0] x_tag,
    input                  x_rd_done,
    input [           7:0] x_rd_done_tag,
    input                  x_wr_done,
    input [           7:0] x_wr_done_tag,

    input        ntt_valid,
    input        ntt_ready,
    input [ 3:0] ntt_slot,
    input        ntt_inverse,
    input [31:0] ntt_p,
    input [31:0] ntt_mu,
    input [31:0] ntt_root,
    input [31:0] ntt_n_inv,
    input        ntt_done,

    input        mac_valid,
    input        mac_ready,
    input [ 1:0] mac_op,
    input [31:0] mac_slots,
    input [ 1:0] mac_ndig,
    input        mac_acc_in,
    input [31:0] mac_p,
    input [31:0] mac_mu,
    input [31:0] mac_half_p,
    input [31:0] mac_p_inv,
    input        mac_skip_c,
    input        mac_done,

    input                  col_valid,
    input                  col_ready,
    input [           2:0] col_kind,
    input [           2:0] col_digit,
    input [AXI_ADDR_W-1:0] col_in_base,
    input [AXI_ADDR_W-1:0] col_out_base,
    input                  col_done,

    input              auto_valid,
    input              auto_ready,
    input [       3:0] auto_src_slot,
    input [       3:0] auto_dst_slot,
    input [       4:0] auto_logn,
    input [      31:0] auto_p,
    input [LOGN_MAX:0] auto_h,
    input              auto_done,
    input              auto_idle,

    input dma_err_valid,
    input unit_abort,
    input dma_idle,
    input ntt_idle,
    input mac_idle,
    input col_idle,

    // latched set and internal state
    input                  running,
    input [           4:0] logn,
    input [           3:0] prm_l,
    input [           3:0] prm_k,
    input [           3:0] prm_alpha,
    input [           3:0] prm_dnum,
    input [           3:0] digit_small,
    input [           3:0] digit_extra,
    input [AXI_ADDR_W-1:0] addr_ws,
    input [      10*6-1:0] sb_wr_app,
    input [      10*6-1:0] sb_rd_app,
    input [      10*6-1:0] sb_wr_cmp,
    input [      10*6-1:0] sb_rd_cmp
);

  localparam AW = AXI_ADDR_W;
  localparam NS = 10;
  localparam WS_DEPTH = 256;
  localparam ST_DONE = 2'd0;
  localparam MAC_TENSOR = 2'd0;
  localparam MAC_KEYIP = 2'd1;
  localparam MAC_FINISH = 2'd2;
  localparam COL_LIFT = 3'd0;
  localparam COL_SCALE_A = 3'd1;
  localparam COL_SCALE_B = 3'd2;
  localparam COL_MODUP = 3'd4;
  localparam FL_DEPTH = 8;

  wire ntt_fire = ntt_valid && ntt_ready;
  wire mac_fire = mac_valid && mac_ready;
  wire col_fire = col_valid && col_ready;
  wire x_fire = x_valid && x_ready;
  wire auto_fire = auto_valid && auto_ready;
  wire cmd_fire = cmd_valid && cmd_ready;
  wire cpl_fire = cpl_valid && cpl_ready;
  wire track = running && !unit_abort;

  // handshakes hold until taken, an abort excepted
  a_ntt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ntt_valid && !ntt_ready |=> unit_abort ||
    (ntt_valid && $stable(
      {ntt_slot, ntt_inverse, ntt_p, ntt_mu, ntt_root, ntt_n_inv}
  )));
  a_mac_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_valid && !mac_ready |=> unit_abort ||
    (mac_valid && $stable(
      {mac_op, mac_slots, mac_ndig, mac_acc_in, mac_p, mac_mu, mac_half_p, mac_p_inv}
  )));
  a_col_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_valid && !col_ready |=> unit_abort ||
    (col_valid && $stable(
      {col_kind, col_digit, col_in_base, col_out_base}
  )));
  a_x_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    x_valid && !x_ready |=> unit_abort ||
    (x_valid && $stable(
      {x_write, x_addr, x_words, x_slot, x_word, x_tag}
  )));
  a_auto_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    auto_valid && !auto_ready |=> unit_abort ||
    (auto_valid && $stable(
      {auto_src_slot, auto_dst_slot, auto_logn, auto_p, auto_h}
  )));
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_status
  ));

  // abort: nothing offered, lowered only once every unit is idle
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    unit_abort |-> !ntt_valid && !mac_valid && !col_valid && !x_valid && !auto_valid);
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      unit_abort
  ) |-> $past(
      dma_idle && ntt_idle && mac_idle && col_idle && (ROTATION == 0 || auto_idle)
  ));
  a_abort_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(unit_abort) |-> $past(dma_err_valid));

  // one command in flight: never lost, never completed twice
  reg cmd_open_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_open_reg <= 1'b0;
    end else if (cmd_fire) begin
      cmd_open_reg <= 1'b1;
    end else if (cpl_fire) begin
      cmd_open_reg <= 1'b0;
    end
  end

  a_cmd_single :
  assert property (@(posedge clk) !rst_n || !cmd_ready || !cmd_open_reg);
  a_cpl_owned :
  assert property (@(posedge clk) !rst_n || !cpl_valid || cmd_open_reg);
  a_no_pass_idle :
  assert property (@(posedge clk)
    !rst_n || cmd_open_reg || !(ntt_valid || mac_valid || col_valid || x_valid || auto_valid));

  // only the rotation build runs automorphisms and FINISH without c'
  a_auto_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) auto_valid |-> ROTATION != 0);
  a_skip_c_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_valid && mac_skip_c |-> ROTATION != 0 && mac_op == MAC_FINISH);

  // slot shadow: a writer excludes every other access
  reg [NS-1:0] sh_writer;
  reg [3:0]    sh_readers [0:NS-1];
  reg [3:0]    ntt_fl_slot [0:FL_DEPTH-1];
  reg [2:0]    ntt_fl_wr;
  reg [2:0]    ntt_fl_rd;
  reg [NS-1:0] mac_fl_rd [0:FL_DEPTH-1];
  reg [NS-1:0] mac_fl_wr [0:FL_DEPTH-1];
  reg [2:0]    mac_fl_wptr;
  reg [2:0]    mac_fl_rptr;
  reg [NS-1:0] ld_busy;
  reg [NS-1:0] st_busy;
  reg [3:0]    auto_fl_src [0:FL_DEPTH-1];
  reg [3:0]    auto_fl_dst [0:FL_DEPTH-1];
  reg [2:0]    auto_fl_wptr;
  reg [2:0]    auto_fl_rptr;

  function automatic [NS-1:0] f_onehot(input [3:0] slot);
    f_onehot = (slot < NS) ? (NS'(1) << slot) : '0;
  endfunction

  function automatic [3:0] f_nib(input [31:0] slots, input integer i);
    f_nib = slots[4*i+:4];
  endfunction

  // slots a MAC pass writes, and those it only reads
  function automatic [NS-1:0] f_mac_wr(input [1:0] op, input [31:0] slots);
    if (op == MAC_TENSOR) begin
      f_mac_wr = f_onehot(f_nib(slots, 4)) | f_onehot(f_nib(slots, 5)) | f_onehot(f_nib(slots, 6));
    end else if (op == MAC_KEYIP) begin
      f_mac_wr = f_onehot(f_nib(slots, 6)) | f_onehot(f_nib(slots, 7));
    end else begin
      f_mac_wr = f_onehot(f_nib(slots, 3));
    end
  endfunction

  function automatic [NS-1:0] f_mac_rd(input [1:0] op, input [31:0] slots, input [1:0] ndig,
                                       input acc_in, input skip_c);
    f_mac_rd = '0;
    if (op == MAC_TENSOR) begin
      for (int i = 0; i < 4; i++) f_mac_rd = f_mac_rd | f_onehot(f_nib(slots, i));
    end else if (op == MAC_KEYIP) begin
      for (int i = 0; i < 6; i++) begin
        if (i < 3 * ndig) f_mac_rd = f_mac_rd | f_onehot(f_nib(slots, i));
      end
      if (acc_in) f_mac_rd = f_mac_rd | f_onehot(f_nib(slots, 6)) | f_onehot(f_nib(slots, 7));
    end else begin
      for (int i = 0; i < (skip_c ? 2 : 3); i++) f_mac_rd = f_mac_rd | f_onehot(f_nib(slots, i));
    end
    f_mac_rd = f_mac_rd & ~f_mac_wr(op, slots);
  endfunction

  function automatic bit f_clash(input [NS-1:0] rd, input [NS-1:0] wr, input [NS-1:0] writer,
                                 input [NS*4-1:0] readers);
    f_clash = 1'b0;
    for (int s = 0; s < NS; s++) begin
      if (wr[s] && (writer[s] || readers[4*s+:4] != 4'd0)) f_clash = 1'b1;
      if (rd[s] && writer[s]) f_clash = 1'b1;
    end
  endfunction

  wire [  NS-1:0] mac_rd_now = f_mac_rd(mac_op, mac_slots, mac_ndig, mac_acc_in, mac_skip_c);
  wire [  NS-1:0] mac_wr_now = f_mac_wr(mac_op, mac_slots);
  wire [  NS-1:0] ntt_now = f_onehot(ntt_slot);
  wire [  NS-1:0] x_now = f_onehot(x_slot);
  wire [  NS-1:0] ntt_ret = f_onehot(ntt_fl_slot[ntt_fl_rd]);
  wire [  NS-1:0] mac_ret_rd = mac_fl_rd[mac_fl_rptr];
  wire [  NS-1:0] mac_ret_wr = mac_fl_wr[mac_fl_rptr];
  wire [  NS-1:0] ld_ret = (track && x_rd_done) ? f_onehot(x_rd_done_tag[3:0]) : '0;
  wire [  NS-1:0] st_ret = (track && x_wr_done) ? f_onehot(x_wr_done_tag[3:0]) : '0;
  wire [  NS-1:0] auto_rd_now = f_onehot(auto_src_slot);
  wire [  NS-1:0] auto_wr_now = f_onehot(auto_dst_slot);
  wire [  NS-1:0] auto_ret_rd = (track && auto_done) ? f_onehot(auto_fl_src[auto_fl_rptr]) : '0;
  wire [  NS-1:0] auto_ret_wr = (track && auto_done) ? f_onehot(auto_fl_dst[auto_fl_rptr]) : '0;

  wire [NS*4-1:0] readers_flat;
  genvar g;
  generate
    for (g = 0; g < NS; g = g + 1) begin : g_flat
      assign readers_flat[4*g+:4] = sh_readers[g];
    end
  endgenerate

  // the accesses of passes starting in the same cycle must not clash either
  wire [NS-1:0] start_wr = (ntt_fire ? ntt_now : '0) | (mac_fire ? mac_wr_now : '0) |
                           (x_fire && !x_write ? x_now : '0) | (auto_fire ? auto_wr_now : '0);
  wire [NS-1:0] start_rd = (mac_fire ? mac_rd_now : '0) | (x_fire && x_write ? x_now : '0) |
                           (auto_fire ? auto_rd_now : '0);

  a_slot_ntt :
  assert property (@(posedge clk) disable iff (!rst_n) ntt_fire |-> !f_clash(
      '0, ntt_now, sh_writer, readers_flat
  ));
  a_slot_mac :
  assert property (@(posedge clk) disable iff (!rst_n) mac_fire |-> !f_clash(
      mac_rd_now, mac_wr_now, sh_writer, readers_flat
  ));
  a_slot_x :
  assert property (@(posedge clk) disable iff (!rst_n) x_fire |-> !f_clash(
      x_write ? x_now : '0, x_write ? '0 : x_now, sh_writer, readers_flat
  ));
  a_slot_auto :
  assert property (@(posedge clk) disable iff (!rst_n) auto_fire |-> !f_clash(
      auto_rd_now, auto_wr_now, sh_writer, readers_flat
  ) && auto_src_slot != auto_dst_slot);
  a_slot_auto_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    auto_fire |->
    (auto_wr_now & ((ntt_fire ? ntt_now : '0) | (mac_fire ? (mac_rd_now | mac_wr_now) : '0) |
                    (x_fire ? x_now : '0))) == '0 &&
    (auto_rd_now & ((ntt_fire ? ntt_now : '0) | (mac_fire ? mac_wr_now : '0) |
                    (x_fire && !x_write ? x_now : '0))) == '0);
  a_slot_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ntt_fire ? 1 : 0) + (mac_fire ? 1 : 0) + (x_fire ? 1 : 0) > 1 |->
    ((ntt_fire ? ntt_now : '0) & (mac_fire ? (mac_rd_now | mac_wr_now) : '0)) == '0 &&
    ((ntt_fire ? ntt_now : '0) & (x_fire ? x_now : '0)) == '0 &&
    ((mac_fire ? mac_wr_now : '0) & (x_fire ? x_now : '0)) == '0 &&
    ((mac_fire ? mac_rd_now : '0) & (x_fire && !x_write ? x_now : '0)) == '0);

  // completions must belong to a pass in flight
  a_ntt_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    track && ntt_done |-> ntt_fl_wr != ntt_fl_rd);
  a_mac_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    track && mac_done |-> mac_fl_wptr != mac_fl_rptr);
  a_auto_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    track && auto_done |-> auto_fl_wptr != auto_fl_rptr);
  a_rd_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    track && x_rd_done |-> !x_rd_done_tag[7] && (ld_busy & ld_ret) != '0);
  a_wr_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    track && x_wr_done |-> x_wr_done_tag[7] && (st_busy & st_ret) != '0);
  a_tag_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!x_rd_done || x_rd_done_tag[6:4] == 3'd0) && (!x_wr_done || x_wr_done_tag[6:4] == 3'd0));
  a_one_store_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    x_fire && x_write |-> (st_busy & x_now) == '0);

  always @(posedge clk) begin
    if (!rst_n || cmd_fire || unit_abort) begin
      sh_writer    <= '0;
      ntt_fl_wr    <= '0;
      ntt_fl_rd    <= '0;
      mac_fl_wptr  <= '0;
      mac_fl_rptr  <= '0;
      auto_fl_wptr <= '0;
      auto_fl_rptr <= '0;
      ld_busy      <= '0;
      st_busy      <= '0;
      for (int s = 0; s < NS; s++) sh_readers[s] <= '0;
    end else begin
      if (ntt_fire) begin
        ntt_fl_slot[ntt_fl_wr] <= ntt_slot;
        ntt_fl_wr <= ntt_fl_wr + 1'b1;
      end
      if (track && ntt_done) begin
        ntt_fl_rd <= ntt_fl_rd + 1'b1;
      end
      if (mac_fire) begin
        mac_fl_rd[mac_fl_wptr] <= mac_rd_now;
        mac_fl_wr[mac_fl_wptr] <= mac_wr_now;
        mac_fl_wptr <= mac_fl_wptr + 1'b1;
      end
      if (track && mac_done) begin
        mac_fl_rptr <= mac_fl_rptr + 1'b1;
      end
      if (auto_fire) begin
        auto_fl_src[auto_fl_wptr] <= auto_src_slot;
        auto_fl_dst[auto_fl_wptr] <= auto_dst_slot;
        auto_fl_wptr <= auto_fl_wptr + 1'b1;
      end
      if (track && auto_done) begin
        auto_fl_rptr <= auto_fl_rptr + 1'b1;
      end
      ld_busy <= (ld_busy & ~ld_ret) | (x_fire && !x_write ? x_now : '0);
      st_busy <= (st_busy & ~st_ret) | (x_fire && x_write ? x_now : '0);
      sh_writer <= (sh_writer & ~((track && ntt_done ? ntt_ret : '0) |
                                  (track && mac_done ? mac_ret_wr : '0) | ld_ret | auto_ret_wr)) |
                   start_wr;
      for (int s = 0; s < NS; s++) begin
        sh_readers[s] <= sh_readers[s] + (start_rd[s] ? 4'd1 : 4'd0) -
                         (track && mac_done && mac_ret_rd[s] ? 4'd1 : 4'd0) -
                         (st_ret[s] ? 4'd1 : 4'd0) - (auto_ret_rd[s] ? 4'd1 : 4'd0);
      end
    end
  end

  // workspace shadow: writes pending per limb and limbs written this command
  reg  [   3:0] ws_pend                         [0:WS_DEPTH-1];
  reg           ws_done                         [0:WS_DEPTH-1];
  reg  [   7:0] st_limb                         [      0:NS-1];
  reg           st_in_ws                        [      0:NS-1];
  reg  [   7:0] col_fl_lo                       [0:FL_DEPTH-1];
  reg  [   7:0] col_fl_n                        [0:FL_DEPTH-1];
  reg           col_fl_ws                       [0:FL_DEPTH-1];
  reg  [   2:0] col_fl_wptr;
  reg  [   2:0] col_fl_rptr;

  wire [AW-1:0] limb_shift = AW'(logn) + AW'(2);

  // layout end in limbs, for the command's own set
  function automatic [9:0] f_ws_end();
    logic [9:0] l, k, alpha, ext;
    l = 10'(prm_l);
    k = 10'(prm_k);
    alpha = 10'(prm_alpha);
    ext = 10'(prm_dnum) * (l + alpha);
    if (ROTATION != 0) begin
      f_ws_end = 10'd2 * l + ext + 10'd2 * alpha + 10'd2 * l;
    end else begin
      f_ws_end = 10'd4 * k + 10'd3 * (l + k) + 10'd3 * k + 10'd3 * l + ext + 10'd2 * alpha +
                 10'd2 * l;
    end
  endfunction

  // A host may place an operand right after the layout end, so the window
  // stops there and not at the area the host reserved.
  function automatic bit f_in_ws(input [AW-1:0] addr);
    f_in_ws = (addr >= addr_ws) && (((addr - addr_ws) >> limb_shift) < AW'(f_ws_end()));
  endfunction

  function automatic [7:0] f_limb(input [AW-1:0] addr);
    f_limb = 8'((addr - addr_ws) >> limb_shift);
  endfunction

  function automatic [7:0] f_col_in(input [2:0] kind, input [2:0] digit);
    case (kind)
      COL_LIFT: f_col_in = 8'(prm_l);
      COL_SCALE_A: f_col_in = 8'(prm_l) + 8'(prm_k);
      COL_SCALE_B: f_col_in = 8'(prm_k);
      COL_MODUP: f_col_in = 8'(digit_small) + ((4'(digit) < digit_extra) ? 8'd1 : 8'd0);
      default: f_col_in = 8'(prm_alpha);
    endcase
  endfunction

  function automatic [7:0] f_col_out(input [2:0] kind);
    case (kind)
      COL_LIFT, COL_SCALE_A: f_col_out = 8'(prm_k);
      COL_MODUP: f_col_out = 8'(prm_l) + 8'(prm_alpha);
      default: f_col_out = 8'(prm_l);
    endcase
  endfunction

  function automatic bit f_in_range(input integer i, input [7:0] lo, input [7:0] n);
    f_in_range = (i >= 32'(lo)) && (i < 32'(lo) + 32'(n));
  endfunction

  function automatic bit f_range_ready(input [7:0] lo, input [7:0] n);
    f_range_ready = 1'b1;
    for (int i = 0; i < WS_DEPTH; i++) begin
      if (f_in_range(i, lo, n) && (!ws_done[i] || ws_pend[i] != 4'd0)) begin
        f_range_ready = 1'b0;
      end
    end
  endfunction

  wire       ld_ws = x_fire && !x_write && f_in_ws(x_addr);
  wire [7:0] ld_limb = f_limb(x_addr);
  wire       col_in_ws = col_fire && f_in_ws(col_in_base);
  wire [7:0] col_in_lo = f_limb(col_in_base);
  wire [7:0] col_in_n = f_col_in(col_kind, col_digit);

  a_ws_load_ready :
  assert property (@(posedge clk) !rst_n || !ld_ws || (ws_done[ld_limb] && ws_pend[ld_limb] == 4'd0));
  a_ws_col_ready :
  assert property (@(posedge clk) !rst_n || !col_in_ws || f_range_ready(col_in_lo, col_in_n));

  wire       st_ws_fire = x_fire && x_write && f_in_ws(x_addr);
  wire       st_ws_ret = track && x_wr_done && st_in_ws[x_wr_done_tag[3:0]];
  wire [7:0] st_ret_limb = st_limb[x_wr_done_tag[3:0]];
  wire       col_out_fire = col_fire && f_in_ws(col_out_base);
  wire [7:0] col_out_lo = f_limb(col_out_base);
  wire [7:0] col_out_n = f_col_out(col_kind);
  wire       col_ret = track && col_done && col_fl_ws[col_fl_rptr];

  a_col_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    track && col_done |-> col_fl_wptr != col_fl_rptr);

  always @(posedge clk) begin
    if (!rst_n || cmd_fire || unit_abort) begin
      col_fl_wptr <= '0;
      col_fl_rptr <= '0;
      for (int i = 0; i < NS; i++) st_in_ws[i] <= 1'b0;
    end else begin
      if (x_fire && x_write) begin
        st_limb[x_slot[3:0]]  <= f_limb(x_addr);
        st_in_ws[x_slot[3:0]] <= f_in_ws(x_addr);
      end
      if (col_fire) begin
        col_fl_lo[col_fl_wptr] <= col_out_lo;
        col_fl_n[col_fl_wptr] <= col_out_n;
        col_fl_ws[col_fl_wptr] <= col_out_fire;
        col_fl_wptr <= col_fl_wptr + 1'b1;
      end
      if (track && col_done) begin
        col_fl_rptr <= col_fl_rptr + 1'b1;
      end
    end
  end

  wire [7:0] st_fire_limb = f_limb(x_addr);
  wire [7:0] col_ret_lo = col_fl_lo[col_fl_rptr];
  wire [7:0] col_ret_n = col_fl_n[col_fl_rptr];

  always @(posedge clk) begin
    if (!rst_n || cmd_fire) begin
      for (int i = 0; i < WS_DEPTH; i++) begin
        ws_pend[i] <= '0;
        ws_done[i] <= 1'b0;
      end
    end else if (running) begin
      for (int i = 0; i < WS_DEPTH; i++) begin
        bit add_store, add_col, sub_store, sub_col;
        add_store = st_ws_fire && (i == 32'(st_fire_limb));
        add_col   = col_out_fire && f_in_range(i, col_out_lo, col_out_n);
        sub_store = st_ws_ret && (i == 32'(st_ret_limb));
        sub_col   = col_ret && f_in_range(i, col_ret_lo, col_ret_n);
        if (sub_store || sub_col) begin
          ws_done[i] <= 1'b1;
        end
        ws_pend[i] <= ws_pend[i] + 4'(add_store) + 4'(add_col) - 4'(sub_store) - 4'(sub_col);
      end
    end
  end

  // rotation: every input limb read before the first output write
  reg [4:0] input_issued_reg;
  reg [4:0] input_done_reg;
  reg [NS-1:0] ld_input_reg;
  wire [AW-1:0] input_end = sm_seq.addr_a_reg + ((AW'(prm_l) << 1) << (logn + 5'd2));
  wire input_load = x_fire && !x_write && x_addr >= sm_seq.addr_a_reg && x_addr < input_end;
  wire input_back = track && x_rd_done && ld_input_reg[x_rd_done_tag[3:0]];

  always @(posedge clk) begin
    if (!rst_n || cmd_fire) begin
      input_issued_reg <= '0;
      input_done_reg   <= '0;
      ld_input_reg     <= '0;
    end else begin
      if (input_load) begin
        input_issued_reg <= input_issued_reg + 1'b1;
      end
      if (input_back) begin
        input_done_reg <= input_done_reg + 1'b1;
      end
      if (x_fire && !x_write) begin
        ld_input_reg[x_slot] <= input_load;
      end
    end
  end

  a_input_read_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ROTATION != 0 && x_fire && x_write && !f_in_ws(
      x_addr
  ) |-> input_issued_reg == 5'(prm_l) * 5'd2 && input_done_reg == 5'(prm_l) * 5'd2);

  // DONE only once every pass has finished
  wire outstanding = (ntt_fl_wr != ntt_fl_rd) || (mac_fl_wptr != mac_fl_rptr) ||
                     (col_fl_wptr != col_fl_rptr) || (ld_busy != '0) || (st_busy != '0) ||
                     (auto_fl_wptr != auto_fl_rptr);

  a_done_complete :
  assert property (@(posedge clk) !rst_n || !(cpl_valid && cpl_status == ST_DONE) || !outstanding);

  // scoreboard counters never run far enough apart to alias
  for (g = 0; g < NS; g = g + 1) begin : g_sb
    a_sb_wr_span :
    assert property (@(posedge clk) disable iff (!rst_n)
      6'(sb_wr_app[6*g+:6] - sb_wr_cmp[6*g+:6]) < 6'd32);
    a_sb_rd_span :
    assert property (@(posedge clk) disable iff (!rst_n)
      6'(sb_rd_app[6*g+:6] - sb_rd_cmp[6*g+:6]) < 6'd32);
  end

  // coverage of the interesting situations
  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(unit_abort));
  c_two_starts :
  cover property (@(posedge clk) disable iff (!rst_n) ntt_fire && mac_fire && x_fire);
  c_done_during_abort :
  cover property (@(posedge clk) disable iff (!rst_n) unit_abort && (x_rd_done || x_wr_done));


  // test plan cover points
  localparam [31:0] PRIME_HIGH_MIN = 32'h7ffc_0000;
  localparam [31:0] PRIME_LOW_12 = 32'h4000_2001;
  localparam [31:0] PRIME_LOW_13 = 32'h4002_0001;
  localparam [7:0] OPCODE_MUL_RELIN = 8'd2;
  localparam [4:0] KEY_PASSES = 5'd2;

  wire key_fire = mac_fire && mac_op == MAC_KEYIP;
  wire [8:0] key_limbs = 9'(sm_seq.dnum_reg) * (9'(prm_l) + 9'(prm_alpha)) * 9'(KEY_PASSES);
  wire [AW-1:0] key_base = sm_seq.addr_key_reg;
  wire [AW-1:0] key_end = key_base + (AW'(key_limbs) << (logn + 5'd2));
  wire key_read = x_fire && !x_write && x_addr >= key_base && x_addr < key_end;
  reg [8:0] key_reads_reg;
  reg [2:0] last_set_reg;
  reg last_relin_reg;
  reg [7:0] since_done_reg;

  always @(posedge clk) begin
    if (!rst_n || cmd_fire) begin
      key_reads_reg <= 9'd0;
    end else if (key_read) begin
      key_reads_reg <= key_reads_reg + 9'd1;
    end
  end

  // commands accepted soon after a done record count as back to back
  always @(posedge clk) begin
    if (!rst_n) begin
      since_done_reg <= 8'hff;
      last_set_reg   <= 3'd0;
      last_relin_reg <= 1'b0;
    end else if (cpl_fire && cpl_status == ST_DONE) begin
      since_done_reg <= 8'd0;
      last_set_reg   <= sm_seq.set_reg;
      last_relin_reg <= sm_seq.is_relin;
    end else if (since_done_reg != 8'hff) begin
      since_done_reg <= since_done_reg + 8'd1;
    end
  end

  wire back_to_back = cmd_fire && since_done_reg < 8'd64;

  c_prime_high :
  cover property (@(posedge clk) disable iff (!rst_n) ntt_fire && ntt_p >= PRIME_HIGH_MIN);
  c_prime_low :
  cover property (@(posedge clk) disable iff (!rst_n)
    ntt_fire && ntt_p == (logn == 5'd12 ? PRIME_LOW_12 : PRIME_LOW_13));
  c_keyip_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) key_fire && prm_l == 4'd1);
  c_keyip_dnum1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    key_fire && prm_l > 4'd1 && prm_alpha == prm_l);
  c_keyip_dnum_l :
  cover property (@(posedge clk) disable iff (!rst_n)
    key_fire && prm_l > 4'd1 && prm_alpha == 4'd1);
  c_set_change :
  cover property (@(posedge clk) disable iff (!rst_n)
    back_to_back && sm_seq.cmd_set != last_set_reg);
  c_relin_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    back_to_back && last_relin_reg && sm_seq.cmd_opcode == OPCODE_MUL_RELIN);
  c_slverr_key_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      dma_err_valid
  ) && sm_seq.is_relin && key_reads_reg != 9'd0 && key_reads_reg < key_limbs);
  c_ws_load_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_issue.ld_head_valid && u_issue.ld_head[u_issue.X_WS] && !u_issue.ready_one_ok);
  c_ws_column_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_issue.col_head_valid && u_issue.col_head[u_issue.C_WS0] && !u_issue.ready_range_ok);
  c_modup_short_digit :
  cover property (@(posedge clk) disable iff (!rst_n)
    col_fire && col_kind == COL_MODUP && digit_extra != 4'd0 &&
    4'(col_digit) == sm_seq.dnum_reg - 4'd1);
  c_abort_units_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(unit_abort) && !ntt_idle && !col_idle);


  localparam [7:0] OPCODE_MUL = 8'd1;
  localparam [1:0] ST_AXI_ERROR = 2'd1;
  localparam [1:0] ST_BAD_PARAM = 2'd2;
  localparam [3:0] STATE_CHECK = 4'd2;
  localparam [3:0] STATE_CHECK_P = 4'd4;

  // validation rules in the order of the specification
  wire [8:0] rules_first = {
    sm_seq.bad_opcode,
    !sm_seq.set_valid_reg,
    sm_seq.bad_logn,
    sm_seq.bad_l,
    sm_seq.bad_dnum,
    sm_seq.bad_k,
    sm_seq.bad_t,
    sm_seq.bad_runs,
    sm_seq.bad_align
  };
  wire p_run_bad = sm_seq.p_end > 6'(sm_seq.ENTRIES);
  wire directory_bad = sm_seq.dir_end > 14'(sm_seq.CONST_DEPTH);
  wire check_first = sm_seq.state_reg == STATE_CHECK;
  wire check_second = sm_seq.state_reg == STATE_CHECK_P;

  c_op_mul :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_fire && sm_seq.cmd_opcode == OPCODE_MUL);
  c_op_mul_relin :
  cover property (@(posedge clk) disable iff (!rst_n)
    cmd_fire && sm_seq.cmd_opcode == OPCODE_MUL_RELIN);
  c_status_done :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_DONE);
  c_status_axi_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_AXI_ERROR);
  c_status_bad_param :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_BAD_PARAM);
  c_bad_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) check_first && rules_first == 9'h100);
  c_bad_set_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) check_first && rules_first == 9'h080);
  c_bad_logn :
  cover property (@(posedge clk) disable iff (!rst_n) check_first && rules_first == 9'h040);
  c_bad_l :
  cover property (@(posedge clk) disable iff (!rst_n) check_first && rules_first == 9'h020);
  c_bad_dnum :
  cover property (@(posedge clk) disable iff (!rst_n) check_first && rules_first == 9'h010);
  c_bad_k :
  cover property (@(posedge clk) disable iff (!rst_n) check_first && rules_first == 9'h008);
  c_bad_t :
  cover property (@(posedge clk) disable iff (!rst_n) check_first && rules_first == 9'h004);
  c_bad_run :
  cover property (@(posedge clk) disable iff (!rst_n) check_first && rules_first == 9'h002);
  c_bad_align :
  cover property (@(posedge clk) disable iff (!rst_n) check_first && rules_first == 9'h001);
  c_bad_p_run :
  cover property (@(posedge clk) disable iff (!rst_n) check_second && p_run_bad && !directory_bad);
  c_bad_directory :
  cover property (@(posedge clk) disable iff (!rst_n) check_second && directory_bad && !p_run_bad);
  c_keyip_one_digit :
  cover property (@(posedge clk) disable iff (!rst_n) key_fire && mac_ndig == 2'd1 && !mac_acc_in);
  c_keyip_one_digit_acc :
  cover property (@(posedge clk) disable iff (!rst_n) key_fire && mac_ndig == 2'd1 && mac_acc_in);
  c_keyip_two_digits :
  cover property (@(posedge clk) disable iff (!rst_n) key_fire && mac_ndig == 2'd2 && !mac_acc_in);
  c_keyip_two_digits_acc :
  cover property (@(posedge clk) disable iff (!rst_n) key_fire && mac_ndig == 2'd2 && mac_acc_in);

  // rotation build
  localparam [7:0] OPCODE_ROTATE = 8'd3;
  localparam [7:0] OPCODE_CONJ = 8'd4;
  localparam [7:0] OPCODE_GALOIS = 8'd5;

  c_op_rotate :
  cover property (@(posedge clk) disable iff (!rst_n)
    cmd_fire && sm_seq.cmd_opcode == OPCODE_ROTATE);
  c_op_conj :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_fire && sm_seq.cmd_opcode == OPCODE_CONJ);
  c_op_galois :
  cover property (@(posedge clk) disable iff (!rst_n)
    cmd_fire && sm_seq.cmd_opcode == OPCODE_GALOIS);
  c_bad_galois :
  cover property (@(posedge clk) disable iff (!rst_n)
    check_second && sm_seq.bad_galois && !p_run_bad && !directory_bad);
  c_finish_skip_c :
  cover property (@(posedge clk) disable iff (!rst_n) mac_fire && mac_skip_c);
  c_auto_with_ntt :
  cover property (@(posedge clk) disable iff (!rst_n) auto_fire && !ntt_idle);
  c_output_over_input :
  cover property (@(posedge clk) disable iff (!rst_n)
    x_fire && x_write && x_addr >= sm_seq.addr_a_reg && x_addr < input_end);

endmodule

bind sm_seq sm_seq_chk #(
    .LOGN_MAX  (LOGN_MAX),
    .AXI_ADDR_W(AXI_ADDR_W),
    .ROTATION  (ROTATION)
) u_sm_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_valid    (cmd_valid),
    .cmd_ready    (cmd_ready),
    .cpl_valid    (cpl_valid),
    .cpl_ready    (cpl_ready),
    .cpl_status   (cpl_status),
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
    .col_idle     (col_idle),
    .running      (running),
    .logn         (logn_reg),
    .prm_l        (l_reg),
    .prm_k        (k_reg),
    .prm_alpha    (alpha_reg),
    .prm_dnum     (dnum_reg),
    .digit_small  (small_reg),
    .digit_extra  (extra_reg),
    .addr_ws      (addr_ws_reg),
    .sb_wr_app    (u_issue.wr_app),
    .sb_rd_app    (u_issue.rd_app),
    .sb_wr_cmp    (u_issue.wr_cmp),
    .sb_rd_cmp    (u_issue.rd_cmp)
);
