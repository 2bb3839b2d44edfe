// Assertions on the column-pass engine, bound into every sm_bconv.
module sm_bconv_chk #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40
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
    input [           3:0] state_reg,
    input                  beat_valid,
    input                  array_valid,
    input [           4:0] array_k,
    input                  v_valid,
    input [           4:0] nout_reg,
    input [           5:0] steps_reg,
    input [           5:0] stored_reg,
    input [           5:0] feed_tile_reg,
    input [           5:0] feed_done_reg,
    input [           5:0] load_tile_reg,
    input [           2:0] shift_reg,
    input [           5:0] rd_cnt_reg    [0:1],
    input [           4:0] wr_cnt_reg    [0:1],
    input [           1:0] out_free_reg
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_RUN = 4'd8;
  localparam TAG_BUF = 5;
  localparam CREDITS = 16;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes hold until accepted, unless the pass is aborted
  a_x_hold :
  assert property (x_valid && !x_ready && !abort |=> x_valid && $stable(
      {x_write, x_addr, x_words, x_slot, x_word, x_tag}
  ));
  a_tin_hold :
  assert property (tin_req_valid && !tin_req_ready && !abort |=> tin_req_valid && $stable(
      {tin_req_slot, tin_req_word}
  ));
  a_tout_hold :
  assert property (tout_req_valid && !tout_req_ready && !abort |=> tout_req_valid && $stable(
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
  assert property (x_valid |-> x_words == (1 << shift_reg));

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
  assert property (pass_done |-> $past(state_reg) == ST_RUN && $past(stored_reg) == 6'd32);
  a_abort_idle :
  assert property ($rose(abort) |-> ##[1:8] idle);
  a_idle_quiet :
  assert property (idle |-> !tin_req_valid && !tout_req_valid && !x_valid && !crd_valid);
  a_x_in_pass :
  assert property (x_valid |-> state_reg != ST_IDLE);

  // tile bookkeeping
  a_rd_done_count :
  assert property (x_rd_done && !abort |-> (rd_cnt_reg[x_rd_done_tag[TAG_BUF]] < steps_reg));
  a_wr_done_count :
  assert property (
    x_wr_done && !abort |-> (wr_cnt_reg[x_wr_done_tag[TAG_BUF]] < nout_reg) &&
      !out_free_reg[x_wr_done_tag[TAG_BUF]]);
  a_tiles_order :
  assert property (
    feed_done_reg <= feed_tile_reg && feed_tile_reg <= load_tile_reg && load_tile_reg <= feed_done_reg + 6'd2);
  a_tiles_bound :
  assert property (stored_reg <= 6'd32 && load_tile_reg <= 6'd32);

  // groups are spaced so that the result chain drains before the next load
  a_chain :
  assert property (
    u_array.pe_done[0] && u_array.drain_valid_reg |->
      u_array.drain_k_reg == u_array.pairs_last);

  // the overflow estimate of a group is ready when its first output is
  a_v_ready :
  assert property (array_valid && array_k == 5'd0 |-> v_valid);
  a_v_room :
  assert property (u_in.s_done_reg |-> u_in.vfifo_in_ready);

  // output FIFO entries are reserved before a group starts
  a_wfifo_room :
  assert property (u_wr.push |-> u_wr.fifo_in_ready);
  a_credit_bound :
  assert property (u_feed.credit_reg + u_wr.fifo_count <= CREDITS);

  // coverage of the interesting cases
  c_abort_busy :
  cover property ($rose(abort) && state_reg == ST_RUN);
  c_tin_stall :
  cover property (tin_req_valid && !tin_req_ready);
  c_tout_stall :
  cover property (tout_req_valid && !tout_req_ready);
  c_back_to_back :
  cover property (pass_done ##[1:20] (pass_valid && pass_ready));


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
  localparam V_W = 36;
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
    .AXI_ADDR_W (AXI_ADDR_W)
) u_chk (.*);
