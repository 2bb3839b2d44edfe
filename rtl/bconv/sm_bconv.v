// Column-pass engine. sm_bconv_ctl loads the conversion constants of a pass,
// sm_bconv_tiles moves 32 coefficient tiles between memory and the tile slots,
// and the feed, the input stage, the element array, sm_scale and the writer
// convert one tile while others are loaded and stored. The rotation build
// (ROTATION = 1) runs MODUP and PCONV only, with 2 L_MAX elements of L_MAX
// constants and no scale-and-round path.
module sm_bconv #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40,
    parameter ROTATION = 0
) (
    input clk,
    input rst_n,

    // column pass queue head from sm_seq
    input                   pass_valid,
    output                  pass_ready,
    input  [           2:0] pass_kind,
    input  [           2:0] pass_digit,
    input  [          12:0] pass_dir,
    input  [           4:0] pass_logn,
    input  [AXI_ADDR_W-1:0] pass_in_base,
    input  [AXI_ADDR_W-1:0] pass_out_base,
    output                  pass_done,
    // the port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input                   abort,
    /* verilator lint_on SYMRSVDWORD */
    output                  idle,

    // constant RAM and prime table port B in sm_cmd
    output        crd_valid,
    output [12:0] crd_addr,
    input  [31:0] crd_data,
    output [ 4:0] tbl_entry,
    input  [31:0] tbl_p,
    input  [31:0] tbl_mu,
    input  [31:0] tbl_half_p,

    // tile transfers on sm_dma port 1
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

    // scratchpad client ports 6 (tile reads) and 7 (tile writes)
    output                tin_req_valid,
    input                 tin_req_ready,
    output [         3:0] tin_req_slot,
    output [LOGN_MAX-4:0] tin_req_word,
    input                 tin_rd_valid,
    input  [       255:0] tin_rd_data,
    output                tout_req_valid,
    input                 tout_req_ready,
    output [         3:0] tout_req_slot,
    output [LOGN_MAX-4:0] tout_req_word,
    output [       255:0] tout_req_wdata
);

  // The shared definitions carry constants and helpers this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // array shape
  localparam LANES = NTT_LANES;
  localparam SLICES = WORD_COEFS / LANES;
  localparam SLICE_W = $clog2(SLICES);
  // MODUP writes l + alpha outputs from alpha inputs, so the rotation build
  // needs 2 L_MAX elements but only L_MAX inputs and constants per element
  localparam PES = ROTATION ? 2 * L_MAX : 2 * L_MAX + 1;
  localparam PE_CONSTS = ROTATION ? L_MAX : 2 * L_MAX;
  localparam CIDX_W = $clog2(PE_CONSTS);
  localparam IN_MAX = ROTATION ? L_MAX : 2 * L_MAX;
  localparam IDX_W = $clog2(IN_MAX);
  localparam STEP_W = 6;
  localparam M_W = 5;
  localparam ACC_CNT_W = 5;

  // Without SCALE_A the estimate v is at most n, which fits V_SMALL_W bits.
  localparam V_SMALL_W = 5;
  localparam V_W = ROTATION ? V_SMALL_W : 36;
  localparam ACC_W = ACC_CNT_W + 62;
  localparam GROUP_W = LOGN_MAX - 8 + SLICE_W;
  localparam TW_W = LOGN_MAX - 8;
  localparam TILE_OUT_W = M_W + TW_W;
  localparam SHIFT_W = 3;
  localparam BUF_W = 4;

  // The output FIFO holds word pairs. Its credits must cover the loop from a
  // group start through the feed, the elements and sm_scale to the FIFO pop,
  // about 40 cycles, or port 7 idles on passes that need it every cycle.
  localparam WFIFO_LOG2 = 5;
  localparam CREDITS = 1 << WFIFO_LOG2;
  localparam CREDIT_W = WFIFO_LOG2 + 1;

  wire flush = abort;
  wire accept = pass_valid && pass_ready;

  // pass shape
  wire ctl_idle;
  wire ctl_pass_done;
  wire stream;
  wire run;
  wire tiles_init;
  wire all_stored;
  wire [M_W-1:0] n;
  wire [M_W-1:0] nout;
  wire raw;
  wire round;
  wire [STEP_W-1:0] steps;
  wire [STEP_W-1:0] gap;
  wire [M_W-1:0] pairs;
  wire [SHIFT_W-1:0] shift;
  wire [WIDX_W-1:0] tile_words;
  wire [TW_W-1:0] tile_words_last;
  wire [GROUP_W-1:0] group_last;
  wire [TILE_OUT_W-1:0] tile_out_last;
  wire [BUF_W-1:0] out_mask;
  wire [3:0] out_stride;

  // constant loads
  wire in_ld_valid;
  wire [IDX_W-1:0] in_ld_idx;
  wire [1:0] in_ld_field;
  wire [31:0] in_ld_data;
  wire prime_valid;
  wire [IDX_W-1:0] prime_idx;
  wire [31:0] prime_p;
  wire [31:0] prime_mu;
  wire [31:0] prime_half;
  wire pe_ld_valid;
  wire [M_W-1:0] pe_ld_pe;
  wire [CIDX_W-1:0] pe_ld_idx;
  wire [31:0] pe_ld_data;
  wire scale_ld_valid;
  wire scale_ld_is_c;
  wire [M_W-1:0] scale_ld_m;
  wire [31:0] scale_ld_data;
  wire [31:0] scale_ld_mu;

  // tiles
  wire tile_go;
  wire [SLOT_W-1:0] tile_slot;
  wire [WIDX_W-1:0] tile_base;

  // datapath
  wire feed_tile_start;
  wire feed_tile_end;
  wire feed_busy;
  wire beat_valid;
  wire [SLICE_W-1:0] beat_slice;
  wire [STEP_W-1:0] beat_step;
  wire beat_first;
  wire beat_last;
  wire bus_valid;
  wire [STEP_W-1:0] bus_step;
  wire bus_first;
  wire bus_last;
  wire [LANES*32-1:0] bus_y;
  wire v_valid;
  wire v_ready;
  wire [LANES*V_W-1:0] v_data;
  wire array_valid;
  wire array_odd;
  wire [M_W-1:0] array_k;
  wire [LANES*ACC_W-1:0] array_acc0;
  wire [LANES*ACC_W-1:0] array_acc1;
  wire res_valid;
  wire res_odd;
  wire [M_W-1:0] res_k;
  wire [LANES*32-1:0] res0;
  wire [LANES*32-1:0] res1;
  wire wr_pop;
  wire wr_tile_done;

  sm_bconv_ctl #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .STEP_W     (STEP_W),
      .M_W        (M_W),
      .IDX_W      (IDX_W),
      .CIDX_W     (CIDX_W),
      .SLICE_W    (SLICE_W),
      .GROUP_W    (GROUP_W),
      .TILE_OUT_W (TILE_OUT_W),
      .SHIFT_W    (SHIFT_W),
      .ROTATION   (ROTATION)
  ) u_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .accept             (accept),
      .pass_kind          (pass_kind),
      .pass_digit         (pass_digit),
      .pass_dir           (pass_dir),
      .pass_logn          (pass_logn),
      .all_stored         (all_stored),
      .pass_done          (ctl_pass_done),
      .ctl_idle           (ctl_idle),
      .crd_valid          (crd_valid),
      .crd_addr           (crd_addr),
      .crd_data           (crd_data),
      .tbl_entry          (tbl_entry),
      .tbl_p              (tbl_p),
      .tbl_mu             (tbl_mu),
      .tbl_half_p         (tbl_half_p),
      .stream             (stream),
      .run                (run),
      .tiles_init         (tiles_init),
      .cfg_n              (n),
      .cfg_nout           (nout),
      .cfg_raw            (raw),
      .cfg_round          (round),
      .cfg_steps          (steps),
      .cfg_gap            (gap),
      .cfg_pairs          (pairs),
      .cfg_shift          (shift),
      .cfg_tile_words     (tile_words),
      .cfg_tile_words_last(tile_words_last),
      .cfg_group_last     (group_last),
      .cfg_tile_out_last  (tile_out_last),
      .in_ld_valid        (in_ld_valid),
      .in_ld_idx          (in_ld_idx),
      .in_ld_field        (in_ld_field),
      .in_ld_data         (in_ld_data),
      .prime_valid        (prime_valid),
      .prime_idx          (prime_idx),
      .prime_p            (prime_p),
      .prime_mu           (prime_mu),
      .prime_half         (prime_half),
      .pe_ld_valid        (pe_ld_valid),
      .pe_ld_pe           (pe_ld_pe),
      .pe_ld_idx          (pe_ld_idx),
      .pe_ld_data         (pe_ld_data),
      .scale_ld_valid     (scale_ld_valid),
      .scale_ld_is_c      (scale_ld_is_c),
      .scale_ld_m         (scale_ld_m),
      .scale_ld_data      (scale_ld_data),
      .scale_ld_mu        (scale_ld_mu)
  );

  sm_bconv_tiles #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .STEP_W     (STEP_W),
      .M_W        (M_W),
      .SHIFT_W    (SHIFT_W),
      .BUF_W      (BUF_W)
  ) u_tiles (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .accept         (accept),
      .pass_in_base   (pass_in_base),
      .pass_out_base  (pass_out_base),
      .stream         (stream),
      .tiles_init     (tiles_init),
      .cfg_steps      (steps),
      .cfg_nout       (nout),
      .cfg_shift      (shift),
      .cfg_tile_words (tile_words),
      .cfg_out_mask   (out_mask),
      .cfg_out_stride (out_stride),
      .tile_go        (tile_go),
      .tile_slot      (tile_slot),
      .tile_base      (tile_base),
      .feed_tile_start(feed_tile_start),
      .feed_tile_end  (feed_tile_end),
      .wr_tile_done   (wr_tile_done),
      .all_stored     (all_stored),
      .x_valid        (x_valid),
      .x_ready        (x_ready),
      .x_write        (x_write),
      .x_addr         (x_addr),
      .x_words        (x_words),
      .x_slot         (x_slot),
      .x_word         (x_word),
      .x_tag          (x_tag),
      .x_rd_done      (x_rd_done),
      .x_rd_done_tag  (x_rd_done_tag),
      .x_wr_done      (x_wr_done),
      .x_wr_done_tag  (x_wr_done_tag)
  );

  sm_bconv_feed #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .STEP_W     (STEP_W),
      .M_W        (M_W),
      .SLICE_W    (SLICE_W),
      .GROUP_W    (GROUP_W),
      .CREDITS    (CREDITS),
      .CREDIT_W   (CREDIT_W)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .run           (run),
      .cfg_steps     (steps),
      .cfg_entries   (pairs),
      .cfg_gap       (gap),
      .cfg_tile_words(tile_words),
      .cfg_group_last(group_last),
      .tile_go       (tile_go),
      .tile_slot     (tile_slot),
      .tile_base     (tile_base),
      .tile_start    (feed_tile_start),
      .tile_end      (feed_tile_end),
      .credit_ret    (wr_pop),
      .tin_req_valid (tin_req_valid),
      .tin_req_ready (tin_req_ready),
      .tin_req_slot  (tin_req_slot),
      .tin_req_word  (tin_req_word),
      .beat_valid    (beat_valid),
      .beat_slice    (beat_slice),
      .beat_step     (beat_step),
      .beat_first    (beat_first),
      .beat_last     (beat_last),
      .busy          (feed_busy)
  );

  sm_bconv_in #(
      .LANES   (LANES),
      .IN_MAX  (IN_MAX),
      .IDX_W   (IDX_W),
      .STEP_W  (STEP_W),
      .SLICE_W (SLICE_W),
      .V_W     (V_W),
      .ROTATION(ROTATION)
  ) u_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cfg_n      ({1'b0, n}),
      .cfg_raw    (raw),
      .cfg_round  (round),
      .ld_valid   (in_ld_valid),
      .ld_idx     (in_ld_idx),
      .ld_field   (in_ld_field),
      .ld_data    (in_ld_data),
      .prime_valid(prime_valid),
      .prime_idx  (prime_idx),
      .prime_p    (prime_p),
      .prime_mu   (prime_mu),
      .prime_half (prime_half),
      .in_valid   (tin_rd_valid && beat_valid),
      .in_slice   (beat_slice),
      .in_step    (beat_step),
      .in_first   (beat_first),
      .in_last    (beat_last),
      .in_data    (tin_rd_data),
      .bus_valid  (bus_valid),
      .bus_step   (bus_step),
      .bus_first  (bus_first),
      .bus_last   (bus_last),
      .bus_y      (bus_y),
      .v_valid    (v_valid),
      .v_ready    (v_ready),
      .v_data     (v_data)
  );

  sm_bconv_array #(
      .LANES (LANES),
      .PES   (PES),
      .CONSTS(PE_CONSTS),
      .CIDX_W(CIDX_W),
      .CNT_W (ACC_CNT_W),
      .STEP_W(STEP_W),
      .M_W   (M_W)
  ) u_array (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .cfg_n    ({1'b0, n}),
      .cfg_nout (nout),
      .cfg_raw  (raw),
      .ld_valid (pe_ld_valid),
      .ld_pe    (pe_ld_pe),
      .ld_idx   (pe_ld_idx),
      .ld_data  (pe_ld_data),
      .in_valid (bus_valid),
      .in_step  (bus_step),
      .in_first (bus_first),
      .in_last  (bus_last),
      .in_y     (bus_y),
      .out_valid(array_valid),
      .out_odd  (array_odd),
      .out_k    (array_k),
      .out_acc0 (array_acc0),
      .out_acc1 (array_acc1)
  );

  sm_scale #(
      .LANES    (LANES),
      .PES      (PES),
      .M_W      (M_W),
      .CNT_W    (ACC_CNT_W),
      .V_W      (V_W),
      .V_SMALL_W(V_SMALL_W),
      .ROTATION (ROTATION)
  ) u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .cfg_raw  (raw),
      .ld_valid (scale_ld_valid),
      .ld_is_c  (scale_ld_is_c),
      .ld_m     (scale_ld_m),
      .ld_data  (scale_ld_data),
      .ld_mu    (scale_ld_mu),
      .in_valid (array_valid),
      .in_odd   (array_odd),
      .in_k     (array_k),
      .in_acc0  (array_acc0),
      .in_acc1  (array_acc1),
      .v_valid  (v_valid),
      .v_ready  (v_ready),
      .v_data   (v_data),
      .out_valid(res_valid),
      .out_odd  (res_odd),
      .out_k    (res_k),
      .out_res0 (res0),
      .out_res1 (res1)
  );

  sm_bconv_wr #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .LANES      (LANES),
      .SLICE_W    (SLICE_W),
      .PES        (PES),
      .M_W        (M_W),
      .FIFO_LOG2  (WFIFO_LOG2),
      .TILE_OUT_W (TILE_OUT_W),
      .BUF_W      (BUF_W)
  ) u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .cfg_nout           (nout),
      .cfg_shift          (shift),
      .cfg_tile_words_last(tile_words_last),
      .cfg_tile_out_last  (tile_out_last),
      .cfg_out_mask       (out_mask),
      .cfg_out_stride     (out_stride),
      .in_valid           (res_valid),
      .in_odd             (res_odd),
      .in_k               (res_k),
      .in_res0            (res0),
      .in_res1            (res1),
      .tout_req_valid     (tout_req_valid),
      .tout_req_ready     (tout_req_ready),
      .tout_req_slot      (tout_req_slot),
      .tout_req_word      (tout_req_word),
      .tout_req_wdata     (tout_req_wdata),
      .pop                (wr_pop),
      .tile_done          (wr_tile_done)
  );

  assign pass_ready = rst_n && ctl_idle && !abort;
  assign pass_done  = ctl_pass_done && !abort;
  assign idle       = ctl_idle && !feed_busy && !tin_req_valid && !tout_req_valid;

endmodule
