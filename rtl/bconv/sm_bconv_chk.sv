// Assertions on the column-pass engine, bound into every sm_bconv.
module sm_bconv_chk #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40,
    parameter ROTATION = 0
) (
    input                  clk,
    input                  rst_n,
    input                  abort,
    input                  pass_valid,
    input                  pass_ready,
    input                  pass_done,
    input                  idle,
    input                  crd_valid,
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
    input                  tin_req_valid,
    input                  tin_req_ready,
    input [           3:0] tin_req_slot,
    input [  LOGN_MAX-4:0] tin_req_word,
    input                  tin_rd_valid,
    input                  tout_req_valid,
    input                  tout_req_ready,
    input [           3:0] tout_req_slot,
    input [  LOGN_MAX-4:0] tout_req_word,
    input [         255:0] tout_req_wdata,
    input                  beat_valid,
    input                  array_valid,
    input [           4:0] array_k,
    input                  v_valid,
    input [           4:0] nout,
    input [           5:0] steps,
    input [           2:0] shift
);

  localparam [3:0] ST_TBL = 4'd5;
  localparam [3:0] ST_RUN = 4'd8;
  localparam BUF_W = 4;
  localparam BUFS = 1 << BUF_W;
  localparam CREDITS = 32;
  localparam [5:0] TILES = 32;

  wire [BUF_W-1:0] rd_buf = x_rd_done_tag[BUF_W-1:0];
  wire [BUF_W-1:0] wr_buf = x_wr_done_tag[BUF_W-1:0];
  wire tin_held = tin_req_valid && !tin_req_ready;
  wire tout_held = tout_req_valid && !tout_req_ready;
  wire left_out = pass_valid && pass_ready && !u_ctl.kind_built;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Scratchpad requests hold until granted, also during an abort. A transfer
  // request on sm_dma may be withdrawn during an abort.
  a_x_hold :
  assert property (x_valid && !x_ready && !abort |=> x_valid && $stable(
      {x_write, x_addr, x_words, x_slot, x_word, x_tag}
  ));
  a_tin_hold :
  assert property (tin_held |=> tin_req_valid && $stable({tin_req_slot, tin_req_word}));
  a_tout_hold :
  assert property (tout_held |=> tout_req_valid && $stable(
      {tout_req_slot, tout_req_word, tout_req_wdata}
  ));

  // slots: input tiles in 10 and 11, output tiles in 12 and 13
  a_tin_slot :
  assert property (tin_req_valid |-> tin_req_slot == 4'd10 || tin_req_slot == 4'd11);
  a_tout_slot :
  assert property (tout_req_valid |-> tout_req_slot == 4'd12 || tout_req_slot == 4'd13);
  a_x_slot :
  assert property (
    x_valid |-> (x_write ? (x_slot == 4'd12 || x_slot == 4'd13) : (x_slot == 4'd10 || x_slot == 4'd11)));
  a_x_words :
  assert property (x_valid |-> x_words == (1 << shift));

  // read data comes back exactly where the reader expects it
  a_rd_align :
  assert property (tin_rd_valid == beat_valid);

  // pass queue and abort
  a_ready_abort :
  assert property (abort |-> !pass_ready);
  a_done_abort :
  assert property (abort |-> !pass_done);
  a_done_pulse :
  assert property (pass_done |=> !pass_done);
  a_done_run :
  assert property (pass_done |-> $past(
      u_ctl.state_reg
  ) == ST_RUN && $past(
      u_tiles.stored_reg
  ) == TILES || $past(
      left_out
  ));

  // a kind that the build leaves out completes in the next cycle, untouched
  a_left_out_done :
  assert property (left_out |=> (pass_done || abort) && u_ctl.ctl_idle);
  a_left_out_quiet :
  assert property (left_out |=> !crd_valid && !x_valid && !$rose(
      tin_req_valid
  ) && !$rose(
      tout_req_valid
  ));
  c_left_out :
  cover property (left_out);
  a_tbl_in_setup :
  assert property (u_ctl.tbl_req_valid_reg |-> $past(u_ctl.state_reg) == ST_TBL);
  a_abort_no_start :
  assert property (abort && !tin_req_valid |=> !tin_req_valid);
  a_abort_no_write :
  assert property (abort && !tout_req_valid |=> !tout_req_valid);
  a_abort_idle :
  assert property (abort && !tin_req_valid && !tout_req_valid |-> ##[0:5] idle);
  a_idle_quiet :
  assert property (idle |-> !tin_req_valid && !tout_req_valid && !x_valid && !crd_valid);
  a_x_in_pass :
  assert property (x_valid |-> !u_ctl.ctl_idle);

  // tile bookkeeping
  a_rd_done_count :
  assert property (x_rd_done && !abort |-> (u_tiles.rd_cnt_reg[rd_buf] < steps) &&
      ((rd_buf & ~u_tiles.in_mask_reg) == '0));
  a_wr_done_count :
  assert property (
    x_wr_done && !abort |-> (u_tiles.wr_cnt_reg[wr_buf] < nout) && !u_tiles.out_free_reg[wr_buf] &&
      ((wr_buf & ~u_tiles.out_mask_reg) == '0));
  a_tiles_order :
  assert property (
    u_tiles.feed_done_reg <= u_tiles.feed_tile_reg && u_tiles.feed_tile_reg <= u_tiles.load_tile_reg &&
      u_tiles.load_tile_reg <= u_tiles.feed_done_reg + u_tiles.in_bufs_reg);
  a_tile_start :
  assert property (u_feed.tile_start |-> $past(u_tiles.tile_go) && !$past(u_feed.tile_start));
  a_tiles_bound :
  assert property (u_tiles.stored_reg <= TILES && u_tiles.load_tile_reg <= TILES);

  // the writer's tile ends with the last word of the highest output limb
  wire wr_last_word = u_wr.accept && (u_wr.out_tword == u_wr.cfg_tile_words_last) &&
      (u_wr.out_m == nout - 5'd1);
  a_tile_done_word :
  assert property (wr_last_word && !abort |=> u_wr.tile_done || abort);
  a_tile_done_only :
  assert property (u_wr.tile_done |-> $past(wr_last_word));

  // a tile buffer lies inside its slot, clear of the next buffer
  a_x_in_buffer :
  assert property (
    x_valid |-> ({1'b0, x_word} + {1'b0, x_words}) <= (x_write ?
      ((({1'b0, x_word} >> u_tiles.out_stride_reg) + 1) << u_tiles.out_stride_reg) :
      ((({1'b0, x_word} >> u_tiles.in_stride_reg) + 1) << u_tiles.in_stride_reg)));
  a_tout_in_buffer :
  assert property (
    tout_req_valid |-> (tout_req_word >> u_tiles.out_stride_reg) == (u_wr.out_buf >> 1));
  a_tin_in_buffer :
  assert property (
    tin_req_valid |-> (tin_req_word >> u_tiles.in_stride_reg) == (u_feed.base_reg >> u_tiles.in_stride_reg));

  // groups are spaced so that the result chain drains before the next load
  a_chain :
  assert property (
    u_array.pe_done[0] && u_array.drain_valid_reg |->
      u_array.drain_k_reg == u_array.pairs_last);

  // An abort or a reset clears every element stage, so no group of the dropped
  // pass finishes and the chain stays empty until a new pass feeds the bus.
  reg dropped_reg;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      dropped_reg <= 1'b1;
    end else if (u_array.in_valid) begin
      dropped_reg <= 1'b0;
    end
  end

  a_dropped_quiet :
  assert property (dropped_reg |-> u_array.pe_done == '0 && !array_valid);

  // the overflow estimate of a group is ready when its first output is
  a_v_ready :
  assert property (array_valid && array_k == 5'd0 |-> v_valid);
  a_v_room :
  assert property (u_in.s_done_reg |-> u_in.vfifo_in_ready);

  // output FIFO entries are reserved before a group starts
  a_wfifo_room :
  assert property (u_wr.push && !abort |-> u_wr.fifo_in_ready);
  a_credit_bound :
  assert property (!abort |-> u_feed.credit_reg + u_wr.fifo_count <= CREDITS);

  // coverage of the interesting cases
  c_abort_busy :
  cover property ($rose(abort) && u_ctl.state_reg == ST_RUN);
  c_tin_stall :
  cover property (tin_req_valid && !tin_req_ready);
  c_tout_stall :
  cover property (tout_req_valid && !tout_req_ready);
  c_back_to_back :
  cover property (pass_done ##[1:20] (pass_valid && pass_ready));
  c_abort_held_request :
  cover property (abort && (tin_held || tout_held));
  c_abort_held_tin :
  cover property ($rose(abort) && tin_held);
  c_abort_held_tout :
  cover property ($rose(abort) && tout_held);
  c_many_buffers :
  cover property (u_tiles.load_tile_reg == u_tiles.feed_done_reg + 6'd8);


  // test plan cover points
  localparam LANES = BUTTERFLIES / 4;
  localparam [63:0] HALF = 64'h8000_0000_0000_0000;
  localparam [63:0] TIE_BAND = 64'd32;
  localparam [63:0] NEAR_BAND = 64'd16384;

  // The fraction of S in SCALE_A. An exact half cannot occur because q is
  // odd, so the tie is S within its own error bound (2^-59) of one half.
  reg scale_tie;
  reg scale_above;
  reg scale_below;
  integer lane;
  always @* begin
    scale_tie   = 1'b0;
    scale_above = 1'b0;
    scale_below = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (sm_bconv.u_in.s_lo_reg[lane*64+:64] - (HALF - TIE_BAND) < 2 * TIE_BAND) begin
        scale_tie = 1'b1;
      end
      if (sm_bconv.u_in.s_lo_reg[lane*64+:64] - HALF < NEAR_BAND) begin
        scale_above = 1'b1;
      end
      if (HALF - sm_bconv.u_in.s_lo_reg[lane*64+:64] - 64'd1 < NEAR_BAND) begin
        scale_below = 1'b1;
      end
    end
  end

  wire scale_done = sm_bconv.u_in.s_done_reg && sm_bconv.u_in.cfg_raw && sm_bconv.u_in.cfg_round;

  c_scale_half_tie :
  cover property (scale_done && scale_tie);
  c_scale_half_above :
  cover property (scale_done && scale_above);
  c_scale_half_below :
  cover property (scale_done && scale_below);



  // fraction estimate v at zero and at its largest value, the input count
  localparam V_W = ROTATION ? 5 : 36;
  reg estimate_zero;
  reg estimate_max;
  integer group;
  always @* begin
    estimate_zero = 1'b0;
    estimate_max  = 1'b0;
    for (group = 0; group < LANES; group = group + 1) begin
      if (sm_bconv.u_in.v_next[group*V_W+:V_W] == '0) begin
        estimate_zero = 1'b1;
      end
      if (sm_bconv.u_in.v_next[group*V_W+:V_W] == V_W'(sm_bconv.u_in.cfg_n)) begin
        estimate_max = 1'b1;
      end
    end
  end

  c_estimate_zero :
  cover property (sm_bconv.u_in.s_done_reg && estimate_zero);
  c_estimate_max :
  cover property (sm_bconv.u_in.s_done_reg && estimate_max);

endmodule

bind sm_bconv sm_bconv_chk #(
    .LOGN_MAX   (LOGN_MAX),
    .L_MAX      (L_MAX),
    .BUTTERFLIES(BUTTERFLIES),
    .AXI_ADDR_W (AXI_ADDR_W),
    .ROTATION   (ROTATION)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (abort),
    .pass_valid    (pass_valid),
    .pass_ready    (pass_ready),
    .pass_done     (pass_done),
    .idle          (idle),
    .crd_valid     (crd_valid),
    .x_valid       (x_valid),
    .x_ready       (x_ready),
    .x_write       (x_write),
    .x_addr        (x_addr),
    .x_words       (x_words),
    .x_slot        (x_slot),
    .x_word        (x_word),
    .x_tag         (x_tag),
    .x_rd_done     (x_rd_done),
    .x_rd_done_tag (x_rd_done_tag),
    .x_wr_done     (x_wr_done),
    .x_wr_done_tag (x_wr_done_tag),
    .tin_req_valid (tin_req_valid),
    .tin_req_ready (tin_req_ready),
    .tin_req_slot  (tin_req_slot),
    .tin_req_word  (tin_req_word),
    .tin_rd_valid  (tin_rd_valid),
    .tout_req_valid(tout_req_valid),
    .tout_req_ready(tout_req_ready),
    .tout_req_slot (tout_req_slot),
    .tout_req_word (tout_req_word),
    .tout_req_wdata(tout_req_wdata),
    .beat_valid    (beat_valid),
    .array_valid   (array_valid),
    .array_k       (array_k),
    .v_valid       (v_valid),
    .nout          (nout),
    .steps         (steps),
    .shift         (shift)
);
