// Bank use of sm_ntt at the scratchpad port, with every pass input free.
module sm_ntt_banks_prop #(
    parameter LOGN_MAX = 5,
    parameter BUTTERFLIES = 4,
    // smallest log2 N the environment offers
    parameter LOGN_LOW = 5,
    // invariants on the unit's registers that make the proof inductive
    parameter HELPERS = 1,
    // cover goals for every transfer at LOGN_MAX
    parameter COVERS = 0
) (
    input                         clk,
    input                         pass_valid,
    input  [                 3:0] pass_slot,
    input                         pass_inverse,
    input  [                 4:0] pass_logn,
    input  [                31:0] pass_p,
    input  [                31:0] pass_mu,
    input  [                31:0] pass_root,
    input  [                31:0] pass_n_inv,
    input                         abort,
    input  [BUTTERFLIES/4*256-1:0] spad_rd_data
);

  localparam L_MAX = 2;
  localparam AXI_ADDR_W = 40;

  `include "sm_defs.vh"

  localparam LANES = NTT_LANES;
  localparam BANK_IDX_W = 5;

  reg init_reg = 1'b0;
  reg rst_n_reg = 1'b0;

  always @(posedge clk) begin
    init_reg  <= 1'b1;
    rst_n_reg <= init_reg;
  end

  wire                        pass_ready;
  wire                        pass_done;
  wire                        idle;
  wire                        spad_own;
  wire [                 3:0] spad_slot;
  wire [           LANES-1:0] spad_rd_en;
  wire [           LANES-1:0] spad_rd_alt;
  wire [    LANES*WIDX_W-1:0] spad_rd_word;
  wire [           LANES-1:0] spad_wr_en;
  wire [           LANES-1:0] spad_wr_alt;
  wire [    LANES*WIDX_W-1:0] spad_wr_word;
  wire [LANES*WORD_W-1:0]     spad_wr_data;

  sm_ntt #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n_reg),
      .pass_valid  (pass_valid),
      .pass_ready  (pass_ready),
      .pass_slot   (pass_slot),
      .pass_inverse(pass_inverse),
      .pass_logn   (pass_logn),
      .pass_p      (pass_p),
      .pass_mu     (pass_mu),
      .pass_root   (pass_root),
      .pass_n_inv  (pass_n_inv),
      .pass_done   (pass_done),
      .abort       (abort),
      .idle        (idle),
      .spad_own    (spad_own),
      .spad_slot   (spad_slot),
      .spad_rd_en  (spad_rd_en),
      .spad_rd_alt (spad_rd_alt),
      .spad_rd_word(spad_rd_word),
      .spad_rd_data(spad_rd_data),
      .spad_wr_en  (spad_wr_en),
      .spad_wr_alt (spad_wr_alt),
      .spad_wr_word(spad_wr_word),
      .spad_wr_data(spad_wr_data)
  );

  // environment
  // Slots 14 and 15 are the ping-pong partner and never hold a pass. The
  // abort level falls only after the unit has reported idle.
  reg abort_past_reg = 1'b0;
  reg idle_past_reg = 1'b0;

  always @(posedge clk) begin
    abort_past_reg <= abort;
    idle_past_reg  <= idle;
  end

  always @(*) begin
    assume (pass_slot < 4'd14);
    assume (pass_logn >= LOGN_LOW[4:0] && pass_logn <= LOGN_MAX[4:0]);
    if (rst_n_reg && abort_past_reg && !idle_past_reg) begin
      assume (abort);
    end
  end

  // The scratchpad decodes the lane accesses with its own mapping. Its
  // clients stay idle, and its read data is not fed back, so only the
  // decode is left after the unused logic is removed.
  wire [      SPAD_PORTS-1:0] c_req_ready;
  wire [      SPAD_PORTS-1:0] c_rd_valid;
  wire [SPAD_PORTS*WORD_W-1:0] c_rd_data;
  wire [    LANES*WORD_W-1:0] ntt_rd_data;

  sm_spad #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_spad (
      .clk        (clk),
      .rst_n      (rst_n_reg),
      .c_req_valid({SPAD_PORTS{1'b0}}),
      .c_req_ready(c_req_ready),
      .c_req_write({SPAD_PORTS{1'b0}}),
      .c_req_slot ({(SPAD_PORTS * SLOT_W) {1'b0}}),
      .c_req_word ({(SPAD_PORTS * WIDX_W) {1'b0}}),
      .c_req_wdata({(SPAD_PORTS * WORD_W) {1'b0}}),
      .c_rd_valid (c_rd_valid),
      .c_rd_data  (c_rd_data),
      .ntt_own    (spad_own),
      .ntt_slot   (spad_slot),
      .ntt_rd_en  (spad_rd_en),
      .ntt_rd_alt (spad_rd_alt),
      .ntt_rd_word(spad_rd_word),
      .ntt_rd_data(ntt_rd_data),
      .ntt_wr_en  (spad_wr_en),
      .ntt_wr_alt (spad_wr_alt),
      .ntt_wr_word(spad_wr_word),
      .ntt_wr_data(spad_wr_data)
  );

  // bank of every lane access as the scratchpad decodes it
  wire [BANK_IDX_W-1:0] rd_bank[0:LANES-1];
  wire [BANK_IDX_W-1:0] wr_bank[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign rd_bank[lane] = u_spad.ntt_rd_bank[lane];
      assign wr_bank[lane] = u_spad.ntt_wr_bank[lane];
    end
  endgenerate

  // Invariants on the unit's own registers, so that induction only starts
  // from stage settings the geometry decoder can produce and from pipeline
  // contents that were read in distinct banks. They are proven like the rest.
  localparam PIPE = 14;

  function automatic distinct_banks;
    input [LANES*WIDX_W-1:0] words;
    integer i;
    integer j;
    begin
      distinct_banks = 1'b1;
      for (i = 0; i < LANES; i = i + 1) begin
        for (j = i + 1; j < LANES; j = j + 1) begin
          if (spad_bank(words[i*WIDX_W+:WIDX_W]) == spad_bank(words[j*WIDX_W+:WIDX_W])) begin
            distinct_banks = 1'b0;
          end
        end
      end
    end
  endfunction

  function automatic [3:0] f_stages;
    input [4:0] logn;
    begin
      f_stages = logn[3:0] - {3'd0, logn[0]};
    end
  endfunction

  function automatic logn_ok;
    input [4:0] logn;
    begin
      logn_ok = logn >= LOGN_LOW[4:0] && logn <= LOGN_MAX[4:0];
    end
  endfunction

  genvar pipe_index;
  generate
    if (HELPERS != 0) begin : g_helpers
    reg       stage_seen_reg;
    reg [4:0] stage_logn_reg;
    reg       stage_inverse_reg;
    reg [3:0] stage_index_reg;

    always @(posedge clk) begin
      if (!rst_n_reg) begin
        stage_seen_reg <= 1'b0;
      end else if (u_dut.start) begin
        stage_seen_reg    <= 1'b1;
        stage_logn_reg    <= u_dut.next_logn;
        stage_inverse_reg <= u_dut.next_inverse;
        stage_index_reg   <= u_dut.seed_stage;
      end
    end

    wire              g_last;
    wire              g_fused;
    wire [       1:0] g_tcode_second;
    wire              g_pair;
    wire [       1:0] g_tcode;
    wire              g_const;
    wire              g_scale;
    wire              g_gs;
    wire              g_l1pair;
    wire              g_l4e0;
    wire [       3:0] g_shift;
    wire [       3:0] g_pair_bit;
    wire [       3:0] g_group_bit;
    wire [WIDX_W-1:0] g_inner_mask;
    wire [       3:0] g_rev_shift;
    wire [  WIDX_W:0] g_cycle_last;
    wire [       3:0] g_run_log;
    wire [WIDX_W-1:0] g_gate_mask;
    wire [       3:0] g_a_index;
    wire [       3:0] g_r_index;
    wire [       3:0] g_half_index;
    wire [       3:0] g_quarter_index;
    wire              g_rd_alt;
    wire              g_rd_lead3;
    wire              g_lat12;
    wire              g_lat15;

    sm_ntt_geom #(
        .LOGN_MAX   (LOGN_MAX),
        .L_MAX      (L_MAX),
        .BUTTERFLIES(BUTTERFLIES),
        .AXI_ADDR_W (AXI_ADDR_W)
    ) u_stage_geom (
        .logn         (stage_logn_reg),
        .inverse      (stage_inverse_reg),
        .stage        (stage_index_reg),
        .second       (1'b0),
        .last         (g_last),
        .fused        (g_fused),
        .tcode_second (g_tcode_second),
        .pair         (g_pair),
        .tcode        (g_tcode),
        .const_twiddle(g_const),
        .scale        (g_scale),
        .gs           (g_gs),
        .l1pair       (g_l1pair),
        .l4e0         (g_l4e0),
        .shift        (g_shift),
        .pair_bit     (g_pair_bit),
        .group_bit    (g_group_bit),
        .inner_mask   (g_inner_mask),
        .rev_shift    (g_rev_shift),
        .cycle_last   (g_cycle_last),
        .run_log      (g_run_log),
        .gate_mask    (g_gate_mask),
        .a_index      (g_a_index),
        .r_index      (g_r_index),
        .half_index   (g_half_index),
        .quarter_index(g_quarter_index),
        .rd_alt       (g_rd_alt),
        .rd_lead3     (g_rd_lead3),
        .lat12        (g_lat12),
        .lat15        (g_lat15)
    );

    wire [3:0] stage_count = f_stages(stage_logn_reg);
    wire [2:0] seed_state = u_dut.u_seed.state_reg;

      always @(*) begin
        if (rst_n_reg && stage_seen_reg) begin
          assert (stage_logn_reg >= LOGN_LOW[4:0] && stage_logn_reg <= LOGN_MAX[4:0]);
          assert (stage_index_reg < stage_count);
          assert (u_dut.st_pair_reg == g_pair && u_dut.st_l1pair_reg == g_l1pair);
          assert (u_dut.st_shift_reg == g_shift && u_dut.st_pair_bit_reg == g_pair_bit);
          assert (u_dut.st_group_bit_reg == g_group_bit);
          assert (u_dut.st_inner_mask_reg == g_inner_mask);
          assert (u_dut.st_rev_shift_reg == g_rev_shift);
          assert (u_dut.st_cycle_last_reg == g_cycle_last);
          assert (u_dut.st_fused_reg == g_fused && u_dut.st_rd_alt_reg == g_rd_alt);
          assert (u_dut.st_lead3_reg == g_rd_lead3);
          assert (u_dut.st_lat12_reg == g_lat12 && u_dut.st_lat15_reg == g_lat15);
        end
        if (rst_n_reg && (seed_state != 3'd0 || u_dut.u_seed.full_reg)) begin
          assert (logn_ok(u_dut.u_seed.logn_reg));
        end
        if (rst_n_reg && seed_state == 3'd1) begin
          assert (u_dut.u_seed.stage_reg == 4'd0);
        end
        if (rst_n_reg && seed_state >= 3'd2 && seed_state <= 3'd4) begin
          assert (u_dut.u_seed.stage_reg < f_stages(u_dut.u_seed.logn_reg));
        end
        if (rst_n_reg && u_dut.seed_valid) begin
          assert (logn_ok(u_dut.next_logn) && u_dut.seed_stage < f_stages(u_dut.next_logn));
        end
        if (rst_n_reg && stage_seen_reg) begin
          assert (logn_ok(u_dut.cur_logn_reg));
          assert (stage_logn_reg == u_dut.cur_logn_reg);
          assert (stage_inverse_reg == u_dut.cur_inverse_reg);
        end
        if (rst_n_reg && u_dut.seed_valid && u_dut.seed_stage != 4'd0) begin
          assert (stage_seen_reg && u_dut.seed_stage < f_stages(u_dut.cur_logn_reg));
        end
        // the seed engine works on the running pass once its second stage is due
        if (rst_n_reg && seed_state >= 3'd2 && seed_state <= 3'd4 &&
            u_dut.u_seed.stage_reg != 4'd0 &&
            !(seed_state == 3'd2 && u_dut.u_seed.full_reg && u_dut.u_seed.stage_reg == 4'd1)) begin
          assert (stage_seen_reg && u_dut.cur_logn_reg == u_dut.u_seed.logn_reg);
          assert (u_dut.cur_inverse_reg == u_dut.u_seed.inverse_reg);
        end
        if (rst_n_reg && (u_dut.st_active_reg || u_dut.count_run_reg)) begin
          assert (stage_seen_reg);
        end
        if (rst_n_reg && u_dut.u_seed.full_reg && seed_state == 3'd0) begin
          assert (u_dut.u_seed.stage_reg == f_stages(u_dut.u_seed.logn_reg));
        end
        // the running stage holds the seeds until its warm-up releases them, and
        // the next seeds are for the following stage or the next pass
        if (rst_n_reg && u_dut.st_active_reg && u_dut.tau_reg < 4'd8) begin
          assert (u_dut.u_seed.full_reg && u_dut.seed_stage == stage_index_reg);
        end
        if (rst_n_reg && stage_seen_reg && u_dut.u_seed.full_reg &&
            !(u_dut.st_active_reg && u_dut.tau_reg < 4'd8)) begin
          assert (u_dut.seed_stage == stage_index_reg + 4'd1 || u_dut.seed_stage == 4'd0);
        end
        if (rst_n_reg && u_dut.u_seed.full_reg && u_dut.seed_stage == 4'd0 && stage_seen_reg &&
            !(u_dut.st_active_reg && u_dut.tau_reg < 4'd8)) begin
          assert (stage_index_reg + 4'd1 == stage_count || !u_dut.st_active_reg);
        end
        if (rst_n_reg) begin
          assert (u_dut.tau_reg <= 4'd8);
          assert (!u_dut.count_run_reg || u_dut.st_active_reg);
          assert (!(seed_state == 3'd3 || seed_state == 3'd4) || !u_dut.u_seed.full_reg);
        end
        // a stage is prepared only once the stage before it has released its seeds
        if (rst_n_reg && (seed_state == 3'd3 || seed_state == 3'd4 ||
                          (seed_state == 3'd2 && !u_dut.u_seed.full_reg))) begin
          assert (!u_dut.st_active_reg || u_dut.tau_reg >= 4'd8);
          if (u_dut.u_seed.stage_reg != 4'd0) begin
            assert (stage_seen_reg && stage_index_reg + 4'd1 == u_dut.u_seed.stage_reg);
          end else begin
            assert (!u_dut.st_active_reg || stage_index_reg + 4'd1 == stage_count);
          end
        end
        if (rst_n_reg && seed_state <= 3'd1 && !u_dut.u_seed.full_reg) begin
          assert (!u_dut.st_active_reg ||
                  (u_dut.tau_reg >= 4'd8 && stage_index_reg + 4'd1 == stage_count));
        end
        if (rst_n_reg && u_dut.u_seed.full_reg && u_dut.seed_stage != 4'd0 &&
            seed_state != 3'd1 && u_dut.u_seed.stage_reg != 4'd0) begin
          assert (stage_seen_reg && u_dut.cur_logn_reg == u_dut.u_seed.logn_reg);
          assert (u_dut.cur_inverse_reg == u_dut.u_seed.inverse_reg);
        end
        // the write side follows the stage being read
        if (rst_n_reg && u_dut.count_run_reg && u_dut.count_reg != 0) begin
          assert (u_dut.dp_wr_alt_reg == !u_dut.st_rd_alt_reg);
          assert (u_dut.dp_lat12_reg == u_dut.st_lat12_reg);
          assert (u_dut.dp_lat15_reg == u_dut.st_lat15_reg);
          assert (u_dut.dp_slot_reg == u_dut.cur_slot_reg);
        end
        // slots 14 and 15 never reach the port
        if (rst_n_reg && (seed_state != 3'd0 || u_dut.u_seed.full_reg)) begin
          assert (u_dut.u_seed.slot_reg < 4'd14);
        end
        if (rst_n_reg && stage_seen_reg) begin
          assert (u_dut.cur_slot_reg < 4'd14);
        end
        if (rst_n_reg && ((|spad_rd_en) || (|spad_wr_en) || (|u_dut.pipe_valid_reg) ||
                          (u_dut.count_run_reg && u_dut.count_reg != 0))) begin
          assert (u_dut.dp_slot_reg < 4'd14);
        end
        // the stage waiting for release is the one before the stage in preparation
        if (rst_n_reg && u_dut.u_seed.full_reg && seed_state != 3'd1 &&
            u_dut.u_seed.stage_reg != 4'd0) begin
          assert (u_dut.u_seed.full_stage_reg + 4'd1 == u_dut.u_seed.stage_reg);
        end
        if (rst_n_reg && u_dut.u_seed.full_reg &&
            (seed_state == 3'd1 || u_dut.u_seed.stage_reg == 4'd0)) begin
          assert (stage_seen_reg);
          assert (u_dut.u_seed.full_stage_reg + 4'd1 == f_stages(u_dut.cur_logn_reg));
        end
        if (rst_n_reg && u_dut.count_run_reg) begin
          assert (stage_seen_reg && u_dut.count_reg <= u_dut.st_cycle_last_reg);
        end
        if (rst_n_reg && (|spad_rd_en)) begin
          assert (distinct_banks(spad_rd_word));
        end
      end
      for (pipe_index = 0; pipe_index < PIPE; pipe_index = pipe_index + 1) begin : g_pipe
        always @(*) begin
          if (rst_n_reg && u_dut.pipe_valid_reg[pipe_index]) begin
            assert (distinct_banks(u_dut.pipe_word_reg[pipe_index]));
          end
        end
      end
    end
  endgenerate

  wire rd_any = |spad_rd_en;
  wire wr_any = |spad_wr_en;

  // reads in distinct banks, writes in distinct banks, never both in one
  genvar first;
  genvar second;
  generate
    for (first = 0; first < LANES; first = first + 1) begin : g_first
      for (second = 0; second < LANES; second = second + 1) begin : g_second
        always @(*) begin
          if (rst_n_reg) begin
            if (first < second && spad_rd_en[first] && spad_rd_en[second]) begin
              assert (rd_bank[first] != rd_bank[second]);
            end
            if (first < second && spad_wr_en[first] && spad_wr_en[second]) begin
              assert (wr_bank[first] != wr_bank[second]);
            end
            if (spad_rd_en[first] && spad_wr_en[second]) begin
              assert (rd_bank[first] != wr_bank[second]);
            end
          end
        end
      end
    end
  endgenerate

  // stage and direction of the last stage started, and of the last final stage
  generate
    if (COVERS != 0) begin : g_covers
      reg [3:0] run_stage_reg;
      reg       run_inverse_reg;
      reg       run_fused_reg;
      reg       last_inverse_reg;

      // The goals need neither an abort nor a gap between passes, and the
      // search is much shorter without them.
      always @(*) begin
        assume (!abort && pass_valid && pass_slot == 4'd0);
      end

      always @(posedge clk) begin
        if (u_dut.start) begin
          run_stage_reg   <= u_dut.seed_stage;
          run_inverse_reg <= u_dut.next_inverse;
          run_fused_reg   <= u_dut.n_fused;
        end
        if (u_dut.start && u_dut.n_last) begin
          last_inverse_reg <= u_dut.next_inverse;
        end
      end

      // every transfer of both directions reads and writes, the fused one included
      genvar cover_stage;
      genvar cover_inverse;
      for (cover_stage = 0; cover_stage < 4; cover_stage = cover_stage + 1) begin : g_stage
        for (cover_inverse = 0; cover_inverse < 2; cover_inverse = cover_inverse + 1) begin : g_dir
          always @(*) begin
            if (rst_n_reg && cover_stage < f_stages(LOGN_MAX[4:0])) begin
              cover (rd_any && run_stage_reg == cover_stage && run_inverse_reg == cover_inverse &&
                     u_dut.cur_logn_reg == LOGN_MAX[4:0]);
              cover (wr_any && !u_dut.st_active_reg && run_stage_reg == cover_stage &&
                     run_inverse_reg == cover_inverse && u_dut.cur_logn_reg == LOGN_MAX[4:0]);
            end
          end
        end
      end
      always @(*) begin
        if (rst_n_reg) begin
          cover (rd_any && run_fused_reg);
          cover (wr_any && !u_dut.st_active_reg && run_fused_reg);
          // the next pass may start before the done of the last one
          cover (pass_done && !last_inverse_reg);
          cover (pass_done && last_inverse_reg);
        end
      end
    end
  endgenerate

endmodule
