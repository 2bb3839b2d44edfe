// Program order of sm_seq for simulation, bound into every instance next to
// sm_seq_chk. Every pass record leaving the expander is kept with what it
// reads and writes, and a pass may be issued only once every earlier pass it
// depends on has completed.
module sm_seq_order_chk #(
    parameter PASSES = 1024
) (
    input clk,
    input rst_n,
    input cmd_valid,
    input cmd_ready,
    input running,
    input unit_abort,

    // pass records in program order
    input       pr_valid,
    input       pr_ready,
    input [2:0] pr_unit,
    input [3:0] pr_slot,
    input [9:0] pr_rd_mask,
    input [9:0] pr_wr_mask,
    input [1:0] pr_mac_op,
    input       pr_mac_acc_in,
    input [2:0] pr_col_kind,
    input       pr_ws0,
    input [7:0] pr_lo0,
    input [7:0] pr_hi0,
    input       pr_ws1,
    input [7:0] pr_lo1,
    input [7:0] pr_hi1,

    // issue and completion
    input       x_valid,
    input       x_ready,
    input       x_write,
    input [3:0] x_slot,
    input       x_rd_done,
    input [3:0] x_rd_done_slot,
    input       x_wr_done,
    input [3:0] x_wr_done_slot,
    input       ntt_valid,
    input       ntt_ready,
    input [3:0] ntt_slot,
    input       ntt_done,
    input       mac_valid,
    input       mac_ready,
    input [1:0] mac_op,
    input       mac_done,
    input       col_valid,
    input       col_ready,
    input [2:0] col_kind,
    input       col_done,
    input       auto_valid,
    input       auto_ready,
    input [3:0] auto_dst_slot,
    input       auto_done
);

  localparam NS = 10;
  localparam IW = $clog2(PASSES);
  localparam [2:0] UNIT_NTT = 3'd0;
  localparam [2:0] UNIT_MAC = 3'd1;
  localparam [2:0] UNIT_LOAD = 3'd2;
  localparam [2:0] UNIT_STORE = 3'd3;
  localparam [2:0] UNIT_COL = 3'd4;
  localparam [2:0] UNIT_AUTO = 3'd5;
  localparam [1:0] MAC_KEYIP = 2'd1;
  localparam STREAMS = 6;

  // pass records
  logic [   3:0] rec_slot         [ PASSES];
  logic [   2:0] rec_kind         [ PASSES];
  logic [NS-1:0] rec_rd           [ PASSES];
  logic [NS-1:0] rec_wr           [ PASSES];
  logic          rec_limb_rd      [ PASSES];
  logic [   7:0] rec_rd_lo        [ PASSES];
  logic [   7:0] rec_rd_hi        [ PASSES];
  logic          rec_limb_wr      [ PASSES];
  logic [   7:0] rec_wr_lo        [ PASSES];
  logic [   7:0] rec_wr_hi        [ PASSES];
  logic          rec_done         [ PASSES];
  logic [IW-1:0] rec_count;
  logic          tracking;

  // first writer of every slot and workspace limb, all ones for none yet
  logic [IW-1:0] first_slot_writer[     NS];
  logic [IW-1:0] first_limb_writer[    256];

  // per unit stream: pass numbers in order, issued and completed counts;
  // transfers complete per slot
  logic [IW-1:0] stream_id        [STREAMS] [PASSES];
  logic [IW-1:0] stream_app       [STREAMS];
  logic [IW-1:0] stream_iss       [STREAMS];
  logic [IW-1:0] stream_cmp       [STREAMS];
  logic [IW-1:0] load_id          [     NS] [PASSES];
  logic [IW-1:0] load_app         [     NS];
  logic [IW-1:0] load_cmp         [     NS];
  logic [IW-1:0] store_id         [     NS] [PASSES];
  logic [IW-1:0] store_app        [     NS];
  logic [IW-1:0] store_cmp        [     NS];

  function automatic int f_stream(input [2:0] unit);
    case (unit)
      UNIT_NTT: f_stream = 0;
      UNIT_MAC: f_stream = 1;
      UNIT_LOAD: f_stream = 2;
      UNIT_STORE: f_stream = 3;
      UNIT_AUTO: f_stream = 5;
      default: f_stream = 4;
    endcase
  endfunction

  wire pr_fire = pr_valid && pr_ready;
  wire cmd_fire = cmd_valid && cmd_ready;
  wire track = tracking && running;
  wire [STREAMS-1:0] fire = {
    auto_valid && auto_ready,
    col_valid && col_ready,
    x_valid && x_ready && x_write,
    x_valid && x_ready && !x_write,
    mac_valid && mac_ready,
    ntt_valid && ntt_ready
  };

  // slots a record reads: its read mask, plus the slots it rewrites in place
  wire reads_own = pr_unit == UNIT_NTT ||
                   (pr_unit == UNIT_MAC && (pr_mac_op != MAC_KEYIP || pr_mac_acc_in));
  wire [NS-1:0] pr_reads = pr_rd_mask | (reads_own ? pr_wr_mask : '0);

  // the pass each stream would issue now, and what is wrong with it
  logic [STREAMS-1:0] beyond;
  logic [STREAMS-1:0] mismatch;
  logic [STREAMS-1:0] raw_slot;
  logic [STREAMS-1:0] waw_slot;
  logic [STREAMS-1:0] war_slot;
  logic [STREAMS-1:0] raw_limb;
  logic [STREAMS-1:0] no_source;

  always_comb begin
    for (int u = 0; u < STREAMS; u++) begin
      logic [IW-1:0] p;
      p = stream_id[u][stream_iss[u]];
      beyond[u] = stream_iss[u] == stream_app[u];
      case (u)
        0: mismatch[u] = ntt_slot != rec_slot[p];
        1: mismatch[u] = mac_op != rec_kind[p][1:0];
        4: mismatch[u] = col_kind != rec_kind[p];
        5: mismatch[u] = auto_dst_slot != rec_slot[p];
        default: mismatch[u] = x_slot != rec_slot[p];
      endcase
      raw_slot[u] = 1'b0;
      waw_slot[u] = 1'b0;
      war_slot[u] = 1'b0;
      raw_limb[u] = 1'b0;
      for (int q = 0; q < PASSES; q++) begin
        if (IW'(q) < p && !beyond[u] && !rec_done[q]) begin
          if ((rec_wr[q] & rec_rd[p]) != '0) raw_slot[u] = 1'b1;
          if ((rec_wr[q] & rec_wr[p]) != '0) waw_slot[u] = 1'b1;
          if ((rec_rd[q] & rec_wr[p]) != '0) war_slot[u] = 1'b1;
          if (rec_limb_wr[q] && rec_limb_rd[p] && rec_wr_lo[q] < rec_rd_hi[p] &&
              rec_rd_lo[p] < rec_wr_hi[q]) begin
            raw_limb[u] = 1'b1;
          end
        end
      end
      no_source[u] = 1'b0;
      for (int s = 0; s < NS; s++) begin
        if (rec_rd[p][s] && first_slot_writer[s] >= p) no_source[u] = 1'b1;
      end
      for (int l = 0; l < 256; l++) begin
        if (rec_limb_rd[p] && l >= 32'(rec_rd_lo[p]) && l < 32'(rec_rd_hi[p]) &&
            first_limb_writer[l] >= p) begin
          no_source[u] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cmd_fire) begin
      rec_count <= '0;
      tracking  <= rst_n;
      for (int u = 0; u < STREAMS; u++) begin
        stream_app[u] <= '0;
        stream_iss[u] <= '0;
        stream_cmp[u] <= '0;
      end
      for (int s = 0; s < NS; s++) first_slot_writer[s] <= '1;
      for (int l = 0; l < 256; l++) first_limb_writer[l] <= '1;
      for (int s = 0; s < NS; s++) begin
        load_app[s]  <= '0;
        load_cmp[s]  <= '0;
        store_app[s] <= '0;
        store_cmp[s] <= '0;
      end
    end else begin
      if (unit_abort) tracking <= 1'b0;
      if (pr_fire) begin
        rec_slot[rec_count] <= pr_slot;
        rec_kind[rec_count] <= pr_unit == UNIT_MAC ? {1'b0, pr_mac_op} : pr_col_kind;
        rec_rd[rec_count] <= pr_reads;
        rec_wr[rec_count] <= pr_wr_mask;
        rec_limb_rd[rec_count] <= pr_ws0 && (pr_unit == UNIT_LOAD || pr_unit == UNIT_COL);
        rec_rd_lo[rec_count] <= pr_lo0;
        rec_rd_hi[rec_count] <= pr_unit == UNIT_COL ? pr_hi0 : pr_lo0 + 8'd1;
        rec_limb_wr[rec_count] <= (pr_unit == UNIT_STORE && pr_ws0) ||
                                  (pr_unit == UNIT_COL && pr_ws1);
        rec_wr_lo[rec_count] <= pr_unit == UNIT_COL ? pr_lo1 : pr_lo0;
        rec_wr_hi[rec_count] <= pr_unit == UNIT_COL ? pr_hi1 : pr_lo0 + 8'd1;
        rec_done[rec_count] <= 1'b0;
        stream_id[f_stream(pr_unit)][stream_app[f_stream(pr_unit)]] <= rec_count;
        stream_app[f_stream(pr_unit)] <= stream_app[f_stream(pr_unit)] + 1'b1;
        if (pr_unit == UNIT_LOAD) begin
          load_id[pr_slot][load_app[pr_slot]] <= rec_count;
          load_app[pr_slot] <= load_app[pr_slot] + 1'b1;
        end
        if (pr_unit == UNIT_STORE) begin
          store_id[pr_slot][store_app[pr_slot]] <= rec_count;
          store_app[pr_slot] <= store_app[pr_slot] + 1'b1;
        end
        rec_count <= rec_count + 1'b1;
        for (int s = 0; s < NS; s++) begin
          if (pr_wr_mask[s] && first_slot_writer[s] == '1) first_slot_writer[s] <= rec_count;
        end
        for (int l = 0; l < 256; l++) begin
          if (((pr_unit == UNIT_STORE && pr_ws0 && l == 32'(pr_lo0)) ||
               (pr_unit == UNIT_COL && pr_ws1 && l >= 32'(pr_lo1) && l < 32'(pr_hi1))) &&
              first_limb_writer[l] == '1) begin
            first_limb_writer[l] <= rec_count;
          end
        end
      end
      for (int u = 0; u < STREAMS; u++) begin
        if (fire[u]) stream_iss[u] <= stream_iss[u] + 1'b1;
      end
      if (track && ntt_done) begin
        rec_done[stream_id[0][stream_cmp[0]]] <= 1'b1;
        stream_cmp[0] <= stream_cmp[0] + 1'b1;
      end
      if (track && mac_done) begin
        rec_done[stream_id[1][stream_cmp[1]]] <= 1'b1;
        stream_cmp[1] <= stream_cmp[1] + 1'b1;
      end
      if (track && col_done) begin
        rec_done[stream_id[4][stream_cmp[4]]] <= 1'b1;
        stream_cmp[4] <= stream_cmp[4] + 1'b1;
      end
      if (track && auto_done) begin
        rec_done[stream_id[5][stream_cmp[5]]] <= 1'b1;
        stream_cmp[5] <= stream_cmp[5] + 1'b1;
      end
      if (track && x_rd_done && x_rd_done_slot < NS) begin
        rec_done[load_id[x_rd_done_slot][load_cmp[x_rd_done_slot]]] <= 1'b1;
        load_cmp[x_rd_done_slot] <= load_cmp[x_rd_done_slot] + 1'b1;
      end
      if (track && x_wr_done && x_wr_done_slot < NS) begin
        rec_done[store_id[x_wr_done_slot][store_cmp[x_wr_done_slot]]] <= 1'b1;
        store_cmp[x_wr_done_slot] <= store_cmp[x_wr_done_slot] + 1'b1;
      end
    end
  end

  generate
    for (genvar u = 0; u < STREAMS; u++) begin : g_stream
      a_appended :
      assert property (@(posedge clk) disable iff (!rst_n) tracking && fire[u] |-> !beyond[u]);
      a_in_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        tracking && fire[u] && !beyond[u] |-> !mismatch[u]);
      a_slot_raw :
      assert property (@(posedge clk) disable iff (!rst_n)
        tracking && fire[u] && !beyond[u] |-> !raw_slot[u]);
      a_slot_waw :
      assert property (@(posedge clk) disable iff (!rst_n)
        tracking && fire[u] && !beyond[u] |-> !waw_slot[u]);
      a_slot_war :
      assert property (@(posedge clk) disable iff (!rst_n)
        tracking && fire[u] && !beyond[u] |-> !war_slot[u]);
      a_limb_raw :
      assert property (@(posedge clk) disable iff (!rst_n)
        tracking && fire[u] && !beyond[u] |-> !raw_limb[u]);
      a_has_source :
      assert property (@(posedge clk) disable iff (!rst_n)
        tracking && fire[u] && !beyond[u] |-> !no_source[u]);
    end
  endgenerate

  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) pr_fire |-> rec_count != '1);

  // The scoreboard proof takes these record shapes and one write per
  // workspace limb and command as given, so every simulated program checks them.
  wire [NS-1:0] slot_bit = NS'(1) << pr_slot;
  logic limb_rewritten;
  always_comb begin
    limb_rewritten = 1'b0;
    for (int l = 0; l < 256; l++) begin
      if (((pr_unit == UNIT_STORE && pr_ws0 && l == 32'(pr_lo0)) ||
           (pr_unit == UNIT_COL && pr_ws1 && l >= 32'(pr_lo1) && l < 32'(pr_hi1))) &&
          first_limb_writer[l] != '1) begin
        limb_rewritten = 1'b1;
      end
    end
  end

  a_record_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracking && pr_fire |->
      (pr_unit == UNIT_NTT || pr_unit == UNIT_LOAD ? pr_wr_mask == slot_bit && pr_rd_mask == '0 :
       pr_unit == UNIT_STORE ? pr_rd_mask == slot_bit && pr_wr_mask == '0 :
       pr_unit == UNIT_COL ? pr_rd_mask == '0 && pr_wr_mask == '0 :
       pr_unit == UNIT_AUTO ? pr_wr_mask == slot_bit && $onehot(
      pr_rd_mask
  ) && (pr_rd_mask & pr_wr_mask) == '0 : (pr_rd_mask & pr_wr_mask) == '0));
  a_limb_written_once :
  assert property (@(posedge clk) disable iff (!rst_n) tracking && pr_fire |-> !limb_rewritten);

endmodule

bind sm_seq sm_seq_order_chk u_order_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_valid     (cmd_valid),
    .cmd_ready     (cmd_ready),
    .running       (running),
    .unit_abort    (unit_abort),
    .pr_valid      (pr_valid),
    .pr_ready      (pr_ready),
    .pr_unit       (pr_unit),
    .pr_slot       (pr_slot),
    .pr_rd_mask    (pr_rd_mask),
    .pr_wr_mask    (pr_wr_mask),
    .pr_mac_op     (pr_mac_op),
    .pr_mac_acc_in (pr_mac_acc_in),
    .pr_col_kind   (pr_col_kind),
    .pr_ws0        (pr_ws0),
    .pr_lo0        (pr_lo0),
    .pr_hi0        (pr_hi0),
    .pr_ws1        (pr_ws1),
    .pr_lo1        (pr_lo1),
    .pr_hi1        (pr_hi1),
    .x_valid       (x_valid),
    .x_ready       (x_ready),
    .x_write       (x_write),
    .x_slot        (x_slot),
    .x_rd_done     (x_rd_done),
    .x_rd_done_slot(x_rd_done_tag[3:0]),
    .x_wr_done     (x_wr_done),
    .x_wr_done_slot(x_wr_done_tag[3:0]),
    .ntt_valid     (ntt_valid),
    .ntt_ready     (ntt_ready),
    .ntt_slot      (ntt_slot),
    .ntt_done      (ntt_done),
    .mac_valid     (mac_valid),
    .mac_ready     (mac_ready),
    .mac_op        (mac_op),
    .mac_done      (mac_done),
    .col_valid     (col_valid),
    .col_ready     (col_ready),
    .col_kind      (col_kind),
    .col_done      (col_done),
    .auto_valid    (auto_valid),
    .auto_ready    (auto_ready),
    .auto_dst_slot (auto_dst_slot),
    .auto_done     (auto_done)
);
