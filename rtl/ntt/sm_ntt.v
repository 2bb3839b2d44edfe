// NTT engine: transforms one limb slot in place with BUTTERFLIES/4 lanes,
// each reading and writing one 8-coefficient word per cycle. Every stage
// reads one of the slot's group and group 7 and writes the other, and the
// write pipeline drains before the next stage reads. Twiddles come from the
// generator, whose seeds the seed engine computes one stage ahead. At odd
// log2 N the last two in-word stages share one transfer at half the read
// rate, so the result still lands in the source slot.
module sm_ntt #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // kept with the common unit parameter list that sm_defs.vh expects
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input clk,
    input rst_n,

    // pass queue head from sm_seq
    input         pass_valid,
    output        pass_ready,
    input  [ 3:0] pass_slot,
    input         pass_inverse,
    input  [ 4:0] pass_logn,
    input  [31:0] pass_p,
    input  [31:0] pass_mu,
    input  [31:0] pass_root,
    input  [31:0] pass_n_inv,
    output        pass_done,
    // the port name is fixed by sm_top
    /* verilator lint_off SYMRSVDWORD */
    input         abort,
    /* verilator lint_on SYMRSVDWORD */
    output        idle,

    // scratchpad ownership port
    output                                  spad_own,
    output [                           3:0] spad_slot,
    output [             BUTTERFLIES/4-1:0] spad_rd_en,
    output [             BUTTERFLIES/4-1:0] spad_rd_alt,
    output [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] spad_rd_word,
    input  [         BUTTERFLIES/4*256-1:0] spad_rd_data,
    output [             BUTTERFLIES/4-1:0] spad_wr_en,
    output [             BUTTERFLIES/4-1:0] spad_wr_alt,
    output [BUTTERFLIES/4*(LOGN_MAX-3)-1:0] spad_wr_word,
    output [         BUTTERFLIES/4*256-1:0] spad_wr_data
);

  // the shared definitions are included whole, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = NTT_LANES;
  localparam WORDS_W = LANES * WIDX_W;
  localparam WARM = 8;
  localparam TAU_W = 4;
  localparam COUNT_W = WIDX_W + 1;

  // chain values of a fused second stage that are held one extra round
  localparam [COUNT_W-1:0] HOLD_FIRST = 5;
  localparam [COUNT_W-1:0] HOLD_SECOND = 7;

  // read to write latency: normal, single-lane pair, fused
  localparam LAT_SHORT = 10;
  localparam LAT_PAIR = 12;
  localparam LAT_FUSED = 15;
  localparam PIPE = LAT_FUSED - 1;
  localparam PAIR_ENTRY = LAT_FUSED - LAT_PAIR;
  localparam SHORT_ENTRY = LAT_FUSED - LAT_SHORT;
  localparam SINCE_W = 4;

  // cycles from the last read of a stage to the next start, latency less lead
  localparam [SINCE_W-1:0] DRAIN_SHORT = LAT_SHORT - 4;
  localparam [SINCE_W-1:0] DRAIN_PAIR = LAT_PAIR - 4;
  localparam [SINCE_W-1:0] DRAIN_FUSED = LAT_FUSED - 4;

  // seed engine
  wire [               3:0] desc_slot;
  wire                      desc_inverse;
  wire [               4:0] desc_logn;
  wire [              31:0] desc_p;
  wire [              31:0] desc_mu;
  wire                      seed_valid;
  wire [               3:0] seed_stage;
  wire                      seed_release;
  wire [BUTTERFLIES*32-1:0] seed_base;
  wire [BUTTERFLIES*32-1:0] seed_base_second;
  wire [              31:0] seed_step_odd;
  wire [              31:0] seed_step_high;
  wire [              31:0] seed_step_high_second;
  wire [              31:0] seed_factor;
  wire [              31:0] seed_factor_second;
  wire [              31:0] seed_const;
  wire [              31:0] seed_scale;
  wire                      seed_busy;

  sm_ntt_seed #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_seed (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (abort),
      .pass_valid           (pass_valid),
      .pass_ready           (pass_ready),
      .pass_slot            (pass_slot),
      .pass_inverse         (pass_inverse),
      .pass_logn            (pass_logn),
      .pass_p               (pass_p),
      .pass_mu              (pass_mu),
      .pass_root            (pass_root),
      .pass_n_inv           (pass_n_inv),
      .desc_slot            (desc_slot),
      .desc_inverse         (desc_inverse),
      .desc_logn            (desc_logn),
      .desc_p               (desc_p),
      .desc_mu              (desc_mu),
      .seed_valid           (seed_valid),
      .seed_stage           (seed_stage),
      .seed_release         (seed_release),
      .seed_base            (seed_base),
      .seed_base_second     (seed_base_second),
      .seed_step_odd        (seed_step_odd),
      .seed_step_high       (seed_step_high),
      .seed_step_high_second(seed_step_high_second),
      .seed_factor          (seed_factor),
      .seed_factor_second   (seed_factor_second),
      .seed_const           (seed_const),
      .seed_scale           (seed_scale),
      .busy                 (seed_busy)
  );

  // running pass
  reg  [       3:0] cur_slot_reg;
  reg               cur_inverse_reg;
  reg  [       4:0] cur_logn_reg;
  reg  [      31:0] cur_p_reg;
  reg  [      31:0] cur_mu_reg;

  // geometry of the stage offered by the seed engine
  wire              next_first = (seed_stage == 4'd0);
  wire [       4:0] next_logn = next_first ? desc_logn : cur_logn_reg;
  wire              next_inverse = next_first ? desc_inverse : cur_inverse_reg;
  wire              n_last;
  wire              n_fused;
  wire [       1:0] n_tcode_second;
  wire              n_pair;
  wire [       1:0] n_tcode;
  wire              n_const;
  wire              n_scale;
  wire              n_gs;
  wire              n_l1pair;
  wire              n_l4e0;
  wire [       3:0] n_shift;
  wire [       3:0] n_pair_bit;
  wire [       3:0] n_group_bit;
  wire [WIDX_W-1:0] n_inner_mask;
  wire [       3:0] n_rev_shift;
  wire [  WIDX_W:0] n_cycle_last;
  wire [       3:0] n_run_log;
  wire [WIDX_W-1:0] n_gate_mask;
  wire [       3:0] n_a_index;
  wire [       3:0] n_r_index;
  wire [       3:0] n_half_index;
  wire [       3:0] n_quarter_index;
  wire              n_rd_alt;
  wire              n_rd_lead3;
  wire              n_lat12;
  wire              n_lat15;

  sm_ntt_geom #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_geom (
      .logn         (next_logn),
      .inverse      (next_inverse),
      .stage        (seed_stage),
      .second       (1'b0),
      .last         (n_last),
      .fused        (n_fused),
      .tcode_second (n_tcode_second),
      .pair         (n_pair),
      .tcode        (n_tcode),
      .const_twiddle(n_const),
      .scale        (n_scale),
      .gs           (n_gs),
      .l1pair       (n_l1pair),
      .l4e0         (n_l4e0),
      .shift        (n_shift),
      .pair_bit     (n_pair_bit),
      .group_bit    (n_group_bit),
      .inner_mask   (n_inner_mask),
      .rev_shift    (n_rev_shift),
      .cycle_last   (n_cycle_last),
      .run_log      (n_run_log),
      .gate_mask    (n_gate_mask),
      .a_index      (n_a_index),
      .r_index      (n_r_index),
      .half_index   (n_half_index),
      .quarter_index(n_quarter_index),
      .rd_alt       (n_rd_alt),
      .rd_lead3     (n_rd_lead3),
      .lat12        (n_lat12),
      .lat15        (n_lat15)
  );

  // the decoder is shared with the seed engine, which uses the rest
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_geometry = &{1'b0, n_l4e0, n_run_log, n_a_index, n_r_index, n_half_index,
                           n_quarter_index};
  /* verilator lint_on UNUSEDSIGNAL */

  // stage registers, loaded when the stage starts its warm-up
  reg st_active_reg;
  reg [TAU_W-1:0] tau_reg;
  reg [COUNT_W-1:0] gen_count_reg;
  reg st_last_reg;
  reg st_first_reg;
  reg st_fused_reg;
  reg [1:0] st_tcode_second_reg;
  reg st_pair_reg;
  reg st_l1pair_reg;
  reg [1:0] st_tcode_reg;
  reg st_const_reg;
  reg st_scale_reg;
  reg st_gs_reg;
  reg [3:0] st_shift_reg;
  reg [3:0] st_pair_bit_reg;
  reg [3:0] st_group_bit_reg;
  reg [WIDX_W-1:0] st_inner_mask_reg;
  reg [3:0] st_rev_shift_reg;
  reg [COUNT_W-1:0] st_cycle_last_reg;
  reg [WIDX_W-1:0] st_gate_mask_reg;
  reg st_rd_alt_reg;
  reg st_lead3_reg;
  reg st_lat12_reg;
  reg st_lat15_reg;
  reg [31:0] st_factor_reg;
  reg [31:0] st_factor_second_reg;
  reg [31:0] st_const_value_reg;
  reg [31:0] st_scale_value_reg;

  // read counter
  reg count_run_reg;
  reg [COUNT_W-1:0] count_reg;

  // datapath configuration, loaded with the first read of a stage
  reg dp_gs_reg;
  reg dp_fused_reg;
  reg [1:0] dp_tcode_second_reg;
  reg dp_const_reg;
  reg dp_scale_reg;
  reg dp_pair_reg;
  reg dp_l1pair_reg;
  reg [1:0] dp_tcode_reg;
  reg [31:0] dp_p_reg;
  reg [31:0] dp_mu_reg;
  reg [31:0] dp_const_value_reg;
  reg [3:0] dp_slot_reg;
  reg dp_wr_alt_reg;
  reg dp_lat12_reg;
  reg dp_lat15_reg;

  // port registers and write pipeline
  reg [LANES-1:0] rd_en_reg;
  reg rd_alt_reg;
  reg [WORDS_W-1:0] rd_word_reg;
  reg rd_half_reg;
  reg rd_last_reg;
  reg [PIPE-1:0] pipe_valid_reg;
  reg [PIPE-1:0] pipe_last_reg;
  reg [WORDS_W-1:0] pipe_word_reg[0:PIPE-1];
  reg [LANES-1:0] wr_en_reg;
  reg [WORDS_W-1:0] wr_word_reg;
  reg wr_last_reg;
  reg [SPAD_RD_LAT-1:0] rd_flight_reg;
  reg [SINCE_W-1:0] since_reg;
  reg [1:0] open_reg;
  reg done_reg;

  // start of the next stage
  // A stage starts when its first read will fall after the last write of the
  // stage before, so a stage that reads three cycles after its start waits
  // one cycle longer than one that reads four cycles after.
  wire [SINCE_W-1:0] drain_base = dp_lat15_reg ? DRAIN_FUSED : dp_lat12_reg ? DRAIN_PAIR : DRAIN_SHORT;
  wire [SINCE_W-1:0] drain_need = drain_base + {{(SINCE_W - 1) {1'b0}}, n_rd_lead3};
  wire start = seed_valid && !st_active_reg && (since_reg >= drain_need) && !abort;

  wire [TAU_W-1:0] lead_m2 = st_lead3_reg ? 4'd1 : 4'd2;
  wire count_start = st_active_reg && !count_run_reg && (tau_reg == lead_m2);
  wire count_end = count_run_reg && (count_reg == st_cycle_last_reg);

  // A stage that reads for fewer cycles than the warm-up stays active until
  // the warm-up has released its seeds, or it would start again on the same
  // seeds. Longer stages end with their last read.
  wire warm_over = (tau_reg >= WARM[TAU_W-1:0] - 4'd1);
  wire stage_end = warm_over && (count_end || !count_run_reg);
  wire dp_load = count_run_reg && (count_reg == {COUNT_W{1'b0}});
  wire rd_issue = count_run_reg && !(st_fused_reg && count_reg[0]);
  wire warm_base = st_active_reg && (tau_reg < 4'd4);
  wire warm_step = st_active_reg && (tau_reg >= 4'd4) && (tau_reg < WARM[TAU_W-1:0]);

  assign seed_release = st_active_reg && (tau_reg == WARM[TAU_W-1:0] - 4'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      st_active_reg <= 1'b0;
      tau_reg <= {TAU_W{1'b0}};
      count_run_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else if (abort) begin
      st_active_reg <= 1'b0;
      count_run_reg <= 1'b0;
    end else begin
      if (start) begin
        st_active_reg <= 1'b1;
        tau_reg <= {TAU_W{1'b0}};
      end else begin
        if (tau_reg != WARM[TAU_W-1:0]) begin
          tau_reg <= tau_reg + 1'b1;
        end
        if (stage_end) begin
          st_active_reg <= 1'b0;
        end
      end
      if (count_start) begin
        count_run_reg <= 1'b1;
        count_reg <= {COUNT_W{1'b0}};
      end else if (count_run_reg) begin
        count_reg <= count_reg + 1'b1;
        if (count_end) begin
          count_run_reg <= 1'b0;
        end
      end
    end
  end

  // the generator counter runs four cycles behind the warm-up count
  always @(posedge clk) begin
    if (start) begin
      gen_count_reg <= {COUNT_W{1'b0}} - {{(COUNT_W - 3) {1'b0}}, 3'd4};
    end else begin
      gen_count_reg <= gen_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      st_last_reg <= n_last;
      st_first_reg <= next_first;
      st_fused_reg <= n_fused;
      st_tcode_second_reg <= n_tcode_second;
      st_pair_reg <= n_pair;
      st_l1pair_reg <= n_l1pair;
      st_tcode_reg <= n_tcode;
      st_const_reg <= n_const;
      st_scale_reg <= n_scale;
      st_gs_reg <= n_gs;
      st_shift_reg <= n_shift;
      st_pair_bit_reg <= n_pair_bit;
      st_group_bit_reg <= n_group_bit;
      st_inner_mask_reg <= n_inner_mask;
      st_rev_shift_reg <= n_rev_shift;
      st_cycle_last_reg <= n_cycle_last;
      st_gate_mask_reg <= n_gate_mask;
      st_rd_alt_reg <= n_rd_alt;
      st_lead3_reg <= n_rd_lead3;
      st_lat12_reg <= n_lat12;
      st_lat15_reg <= n_lat15;
      st_factor_reg <= seed_factor;
      st_factor_second_reg <= seed_factor_second;
      st_const_value_reg <= seed_const;
      st_scale_value_reg <= seed_scale;
      if (next_first) begin
        cur_slot_reg <= desc_slot;
        cur_inverse_reg <= desc_inverse;
        cur_logn_reg <= desc_logn;
        cur_p_reg <= desc_p;
        cur_mu_reg <= desc_mu;
      end
    end
  end

  always @(posedge clk) begin
    if (dp_load) begin
      dp_gs_reg <= st_gs_reg;
      dp_fused_reg <= st_fused_reg;
      dp_tcode_second_reg <= st_tcode_second_reg;
      dp_const_reg <= st_const_reg;
      dp_scale_reg <= st_scale_reg;
      dp_pair_reg <= st_pair_reg;
      dp_l1pair_reg <= st_l1pair_reg;
      dp_tcode_reg <= st_tcode_reg;
      dp_p_reg <= cur_p_reg;
      dp_mu_reg <= cur_mu_reg;
      dp_const_value_reg <= st_const_value_reg;
      dp_slot_reg <= cur_slot_reg;
      dp_wr_alt_reg <= !st_rd_alt_reg;
    end
  end

  // the drain length must follow the stage until its last write
  always @(posedge clk) begin
    if (!rst_n) begin
      dp_lat12_reg <= 1'b0;
      dp_lat15_reg <= 1'b0;
    end else if (dp_load) begin
      dp_lat12_reg <= st_lat12_reg;
      dp_lat15_reg <= st_lat15_reg;
    end
  end

  // read addresses, a fused transfer reads on even counts
  wire [ WIDX_W-1:0] count_address = st_fused_reg ? count_reg[WIDX_W:1] : count_reg[WIDX_W-1:0];
  wire [WORDS_W-1:0] words;
  sm_ntt_addr #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_addr (
      .count     (count_address),
      .pair      (st_pair_reg),
      .l1pair    (st_l1pair_reg),
      .shift     (st_shift_reg),
      .pair_bit  (st_pair_bit_reg),
      .group_bit (st_group_bit_reg),
      .inner_mask(st_inner_mask_reg),
      .rev_shift (st_rev_shift_reg),
      .words     (words)
  );

  wire rd_fire = |rd_en_reg;
  wire wr_fire = |wr_en_reg;
  integer stage_index;

  // A shorter stage enters the write pipeline further down, so the exit stays
  // fixed and nothing left in the pipeline is seen twice.
  wire enter_pair = dp_lat12_reg;
  wire enter_short = !dp_lat12_reg && !dp_lat15_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rd_en_reg <= {LANES{1'b0}};
      rd_last_reg <= 1'b0;
      pipe_valid_reg <= {PIPE{1'b0}};
      pipe_last_reg <= {PIPE{1'b0}};
      wr_en_reg <= {LANES{1'b0}};
      wr_last_reg <= 1'b0;
    end else begin
      rd_en_reg <= {LANES{rd_issue}};
      rd_last_reg <= count_end && st_last_reg;
      pipe_valid_reg <= {pipe_valid_reg[PIPE-2:0], rd_fire && dp_lat15_reg};
      pipe_last_reg <= {pipe_last_reg[PIPE-2:0], rd_last_reg && dp_lat15_reg};
      pipe_valid_reg[PAIR_ENTRY] <= enter_pair ? rd_fire : pipe_valid_reg[PAIR_ENTRY-1];
      pipe_last_reg[PAIR_ENTRY] <= enter_pair ? rd_last_reg : pipe_last_reg[PAIR_ENTRY-1];
      pipe_valid_reg[SHORT_ENTRY] <= enter_short ? rd_fire : pipe_valid_reg[SHORT_ENTRY-1];
      pipe_last_reg[SHORT_ENTRY] <= enter_short ? rd_last_reg : pipe_last_reg[SHORT_ENTRY-1];
      wr_en_reg <= {LANES{pipe_valid_reg[PIPE-1]}};
      wr_last_reg <= pipe_last_reg[PIPE-1];
    end
  end

  always @(posedge clk) begin
    rd_alt_reg <= st_rd_alt_reg;
    rd_word_reg <= words;
    rd_half_reg <= count_reg[0];
    pipe_word_reg[0] <= rd_word_reg;
    for (stage_index = 1; stage_index < PIPE; stage_index = stage_index + 1) begin
      pipe_word_reg[stage_index] <= pipe_word_reg[stage_index-1];
    end
    if (enter_pair) begin
      pipe_word_reg[PAIR_ENTRY] <= rd_word_reg;
    end
    if (enter_short) begin
      pipe_word_reg[SHORT_ENTRY] <= rd_word_reg;
    end
    wr_word_reg <= pipe_word_reg[PIPE-1];
  end

  // ownership, completion and idle
  wire open_add = dp_load && st_first_reg && !abort;
  wire open_sub = wr_fire && wr_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_flight_reg <= {SPAD_RD_LAT{1'b0}};
      since_reg <= {SINCE_W{1'b1}};
      open_reg <= 2'd0;
      done_reg <= 1'b0;
    end else begin
      rd_flight_reg <= {rd_flight_reg[SPAD_RD_LAT-2:0], rd_fire};
      if (rd_fire) begin
        since_reg <= {{(SINCE_W - 1) {1'b0}}, 1'b1};
      end else if (since_reg != {SINCE_W{1'b1}}) begin
        since_reg <= since_reg + 1'b1;
      end
      if (abort) begin
        open_reg <= 2'd0;
        done_reg <= 1'b0;
      end else begin
        open_reg <= open_reg + {1'b0, open_add} - {1'b0, open_sub};
        done_reg <= open_sub;
      end
    end
  end

  // twiddle generator
  wire [BUTTERFLIES*32-1:0] gen_value;
  wire [BUTTERFLIES*32-1:0] gen_top;
  wire gate = ((gen_count_reg[WIDX_W-1:0] & st_gate_mask_reg) == {WIDX_W{1'b0}});
  wire hold = st_fused_reg && !warm_base && !warm_step &&
              ((gen_count_reg == HOLD_FIRST) || (gen_count_reg == HOLD_SECOND));

  sm_ntt_twiddle #(
      .BUTTERFLIES(BUTTERFLIES)
  ) u_twiddle (
      .clk             (clk),
      .rst_n           (rst_n),
      .warm_base       (warm_base),
      .warm_step       (warm_step),
      .scale           (st_scale_reg && !warm_base && !warm_step),
      .slot            (gen_count_reg[1:0]),
      .gate            (gate),
      .fused           (st_fused_reg),
      .hold            (hold),
      .base            (seed_base),
      .base_second     (seed_base_second),
      .step_odd        (seed_step_odd),
      .step_high       (seed_step_high),
      .step_high_second(seed_step_high_second),
      .factor          (st_factor_reg),
      .factor_second   (st_factor_second_reg),
      .scale_factor    (st_scale_value_reg),
      .top             (gen_top),
      .p               (cur_p_reg),
      .mu              (cur_mu_reg),
      .value           (gen_value)
  );

  // butterflies
  sm_ntt_datapath #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_datapath (
      .clk          (clk),
      .rst_n        (rst_n),
      .gs           (dp_gs_reg),
      .fused        (dp_fused_reg),
      .const_twiddle(dp_const_reg),
      .scale        (dp_scale_reg),
      .pair         (dp_pair_reg),
      .l1pair       (dp_l1pair_reg),
      .tcode        (dp_tcode_reg),
      .tcode_second (dp_tcode_second_reg),
      .p            (dp_p_reg),
      .mu           (dp_mu_reg),
      .const_value  (dp_const_value_reg),
      .rd_fire      (rd_fire),
      .rd_half      (rd_half_reg),
      .rd_data      (spad_rd_data),
      .gen_value    (gen_value),
      .gen_top      (gen_top),
      .wr_data      (spad_wr_data)
  );

  assign pass_done = done_reg && !abort;
  assign idle = !seed_busy && !seed_valid && !st_active_reg && !count_run_reg &&
                !rd_fire && !(|rd_flight_reg) && !(|pipe_valid_reg) && !wr_fire &&
                (open_reg == 2'd0) && !done_reg;
  assign spad_own = (open_reg != 2'd0);
  assign spad_slot = dp_slot_reg;
  assign spad_rd_en = rd_en_reg;
  assign spad_rd_alt = {LANES{rd_alt_reg}};
  assign spad_rd_word = rd_word_reg;
  assign spad_wr_en = wr_en_reg;
  assign spad_wr_alt = {LANES{dp_wr_alt_reg}};
  assign spad_wr_word = wr_word_reg;

endmodule
