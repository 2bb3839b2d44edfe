// Assertions of sm_ntt, bound into every instance.
module sm_ntt_chk #(
    parameter LOGN_MAX = 14,
    parameter BUTTERFLIES = 16
) (
    input                                  clk,
    input                                  rst_n,
    input                                  pass_valid,
    input                                  pass_ready,
    input                                  pass_done,
    input                                  abort,
    input                                  idle,
    input                                  spad_own,
    input [                           3:0] spad_slot,
    input [             BUTTERFLIES/4-1:0] spad_rd_en,
    input [             BUTTERFLIES/4-1:0] spad_rd_alt,
    input [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] spad_rd_word,
    input [             BUTTERFLIES/4-1:0] spad_wr_en,
    input [             BUTTERFLIES/4-1:0] spad_wr_alt,
    input [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] spad_wr_word,
    input [         BUTTERFLIES/4*256-1:0] spad_wr_data,

    // internals
    input [31:0] dp_p,
    input [13:0] pipe_valid,
    input        dp_load,
    input        seed_issue,
    input        seed_stalled,
    input        seed_wb_valid,
    input [31:0] seed_wb_value,
    input [31:0] seed_p,
    input [ 4:0] seed_inflight,
    input [ 4:0] seed_pc,
    input        seed_valid,
    input        seed_release,
    input        stage_start,
    input [ 1:0] open_count,
    input        wr_last
);

  localparam LANES = BUTTERFLIES / 4;
  localparam WIDX_W = LOGN_MAX - 3;

  // seed program slots
  /* verilator lint_off UNUSEDPARAM */
  `include "ntt/sm_ntt_seed.vh"
  /* verilator lint_on UNUSEDPARAM */

  function automatic logic [1:0] bank_of(input logic [WIDX_W-1:0] word);
    logic [1:0] b;
    logic [WIDX_W:0] padded;
    b = 2'b00;
    padded = {1'b0, word};
    for (int d = 0; d < WIDX_W; d += 2) b ^= padded[d+:2];
    return b;
  endfunction

  function automatic logic banks_distinct(input logic [LANES-1:0] en,
                                          input logic [LANES*WIDX_W-1:0] words);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < LANES; i++) begin
      for (int j = i + 1; j < LANES; j++) begin
        if (en[i] && en[j] && bank_of(words[i*WIDX_W+:WIDX_W]) == bank_of(words[j*WIDX_W+:WIDX_W]))
          ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic groups_apart(
      input logic [LANES-1:0] rd_en, input logic [LANES-1:0] rd_alt, input logic [LANES-1:0] wr_en,
      input logic [LANES-1:0] wr_alt);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < LANES; i++) begin
      for (int j = 0; j < LANES; j++) begin
        if (rd_en[i] && wr_en[j] && rd_alt[i] == wr_alt[j]) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic residues_below(input logic [LANES-1:0] en,
                                          input logic [LANES*256-1:0] data, input logic [31:0] p);
    logic ok;
    ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 8; c++) begin
        if (en[l] && data[l*256+c*32+:32] >= p) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  wire rd_any = |spad_rd_en;
  wire wr_any = |spad_wr_en;

  // passes accepted and not yet done
  int  open_passes;
  int  abort_cycles;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      open_passes <= 0;
    end else begin
      open_passes <= open_passes + ((pass_valid && pass_ready) ? 1 : 0) - (pass_done ? 1 : 0);
    end
    if (!rst_n || !abort || idle) begin
      abort_cycles <= 0;
    end else begin
      abort_cycles <= abort_cycles + 1;
    end
  end

  // pass queue
  a_no_accept_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !pass_ready);
  a_done_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done && !abort |-> open_passes > 0);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |=> !pass_done);
  a_abort_reaches_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort_cycles < 16);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !rd_any && !wr_any && !spad_own && open_passes == 0);
  a_own_open_pass :
  assert property (@(posedge clk) disable iff (!rst_n) open_passes == 0 |-> !spad_own);
  a_open_count :
  assert property (@(posedge clk) disable iff (!rst_n) open_count <= open_passes);

  // scratchpad port
  a_read_banks :
  assert property (@(posedge clk) disable iff (!rst_n) rd_any |-> banks_distinct(
      spad_rd_en, spad_rd_word
  ));
  a_write_banks :
  assert property (@(posedge clk) disable iff (!rst_n) wr_any |-> banks_distinct(
      spad_wr_en, spad_wr_word
  ));
  a_read_write_groups :
  assert property (@(posedge clk) disable iff (!rst_n) rd_any && wr_any |-> groups_apart(
      spad_rd_en, spad_rd_alt, spad_wr_en, spad_wr_alt
  ));
  a_lanes_same_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_any |-> (spad_rd_alt == {LANES{spad_rd_alt[0]}}));
  a_access_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_any || wr_any |-> spad_own && spad_slot < 4'd14);
  a_slot_change_drained :
  assert property (@(posedge clk) disable iff (!rst_n) spad_own && $past(
      spad_own
  ) && spad_slot != $past(
      spad_slot
  ) |-> !wr_any && $past(
      pipe_valid == '0
  ));
  a_stage_switch_drained :
  assert property (@(posedge clk) disable iff (!rst_n) dp_load |-> pipe_valid == '0);
  a_write_group_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_any && $past(
      wr_any
  ) |-> spad_wr_alt == $past(
      spad_wr_alt
  ));
  a_last_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_last |-> wr_any);
  a_written_residues :
  assert property (@(posedge clk) disable iff (!rst_n) wr_any |-> residues_below(
      spad_wr_en, spad_wr_data, dp_p
  ));

  // seed engine
  a_seed_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n) seed_issue |-> !seed_stalled);
  a_seed_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) seed_inflight <= 5'd5);
  a_seed_residue :
  assert property (@(posedge clk) disable iff (!rst_n) seed_wb_valid |-> seed_wb_value < seed_p);
  a_seed_pc_range :
  assert property (@(posedge clk) disable iff (!rst_n) seed_pc <= OP_END);
  a_seed_release_full :
  assert property (@(posedge clk) disable iff (!rst_n) seed_release |-> seed_valid);

  // every stage releases its seeds before the next one starts, however short
  logic release_due;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      release_due <= 1'b0;
    end else if (stage_start) begin
      release_due <= 1'b1;
    end else if (seed_release) begin
      release_due <= 1'b0;
    end
  end

  a_stage_released :
  assert property (@(posedge clk) disable iff (!rst_n) stage_start |-> !release_due);


  // test plan cover points
  wire barrett_valid = sm_ntt.u_datapath.g_unit[0].u_butterfly.u_mul.u_red.s4_valid_reg;
  wire barrett_r2_negative = $signed(sm_ntt.u_datapath.g_unit[0].u_butterfly.u_mul.u_red.s4_r2) < 0;

  c_barrett_minus_2p :
  cover property (@(posedge clk) disable iff (!rst_n) barrett_valid && !barrett_r2_negative);

endmodule

bind sm_ntt sm_ntt_chk #(
    .LOGN_MAX   (LOGN_MAX),
    .BUTTERFLIES(BUTTERFLIES)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pass_valid   (pass_valid),
    .pass_ready   (pass_ready),
    .pass_done    (pass_done),
    .abort        (abort),
    .idle         (idle),
    .spad_own     (spad_own),
    .spad_slot    (spad_slot),
    .spad_rd_en   (spad_rd_en),
    .spad_rd_alt  (spad_rd_alt),
    .spad_rd_word (spad_rd_word),
    .spad_wr_en   (spad_wr_en),
    .spad_wr_alt  (spad_wr_alt),
    .spad_wr_word (spad_wr_word),
    .spad_wr_data (spad_wr_data),
    .dp_p         (dp_p_reg),
    .pipe_valid   (pipe_valid_reg),
    .dp_load      (dp_load),
    .seed_issue   (u_seed.issue),
    .seed_stalled (u_seed.stalled),
    .seed_wb_valid(u_seed.wb_valid),
    .seed_wb_value(u_seed.wb_value),
    .seed_p       (u_seed.p_reg),
    .seed_inflight(u_seed.inflight_reg),
    .seed_pc      (u_seed.pc_reg),
    .seed_valid   (seed_valid),
    .seed_release (seed_release),
    .stage_start  (start),
    .open_count   (open_reg),
    .wr_last      (wr_last_reg)
);
