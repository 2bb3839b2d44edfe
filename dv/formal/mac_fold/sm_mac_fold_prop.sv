// sm_mac_acc and sm_mac_red at one lane group, fed the beats of sm_mac_core.
module sm_mac_fold_prop (
  input             clk,
  input             rst_in,
  input             en,
  input             beat,
  input  [     1:0] op_in,
  input             acc_in_in,
  input             two_digits_in,
  input  [8*64-1:0] product_in,
  input  [8*64-1:0] cross_in,
  input  [8*32-1:0] add_in,
  input  [3*32-1:0] fold_add_in,
  input  [4*32-1:0] fold_sub,
  input  [    31:0] p,
  input  [    31:0] mu
);

  localparam COEFS = 8;
  localparam SUM_W = 64;
  localparam WIDX_W = 3;
  localparam TAG_W = WIDX_W + 2;
  localparam [1:0] MAC_TENSOR = 2'd0;
  localparam [1:0] MAC_KEYIP = 2'd1;
  localparam [1:0] MAC_FINISH = 2'd2;

  // Residues are below p < 2^31, so a residue is at most LIM, a product of
  // two at most PROD and the sum of the cross terms a0 b1 + a1 b0 at most
  // 2 PROD. No sum that sm_mac_core closes exceeds BOUND.
  localparam [SUM_W-1:0] LIM = 64'd2147483646;
  localparam [SUM_W-1:0] PROD = LIM * LIM;
  localparam [SUM_W-1:0] BOUND = 2 * PROD + LIM;

  // reset in the first cycle, then whenever the environment flushes
  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  wire rst_n = !init_reg && !rst_in;

  // word position and configuration, as stages 0 to 2 of sm_mac_core at
  // one lane group (three TENSOR phases, two KEYIP phases)
  reg       step_reg;
  reg [1:0] phase_reg;
  reg [1:0] op_reg;
  reg       acc_in_reg;
  reg       two_digits_reg;

  wire word_start = !step_reg && phase_reg == 2'd0;
  wire [1:0] op = word_start ? op_in : op_reg;
  wire acc_in = word_start ? acc_in_in : acc_in_reg;
  wire two_digits = word_start ? two_digits_in : two_digits_reg;
  wire op_tensor = op == MAC_TENSOR;
  wire op_keyip = op == MAC_KEYIP;
  wire two_steps = op_keyip && (two_digits || acc_in);
  wire [1:0] phases = op_tensor ? 2'd3 : op_keyip ? 2'd2 : 2'd1;
  wire last_phase = phase_reg == phases - 2'd1;
  wire last_step = step_reg || !two_steps;

  reg       lane_valid;
  reg [1:0] lane_target;
  reg [2:0] close;
  reg [2:0] add_target;

  always @(*) begin
    lane_valid  = 1'b1;
    lane_target = 2'd0;
    close       = 3'b000;
    add_target  = 3'b000;
    if (op_tensor) begin
      lane_target = (phase_reg == 2'd0) ? 2'd0 : (phase_reg == 2'd1) ? 2'd2 : 2'd1;
      close       = {phase_reg == 2'd1, phase_reg == 2'd2, phase_reg == 2'd0};
    end else if (op_keyip) begin
      lane_valid    = !step_reg || two_digits;
      lane_target   = {1'b0, phase_reg[0]};
      close[0]      = last_step && phase_reg == 2'd0;
      close[1]      = last_step && phase_reg == 2'd1;
      add_target[0] = acc_in && !step_reg && phase_reg == 2'd0;
      add_target[1] = acc_in && step_reg && phase_reg == 2'd0;
    end else begin
      close[0]      = 1'b1;
      add_target[0] = 1'b1;
    end
  end

  // lane products: the Karatsuba product of a word is c0 + c2 plus its
  // cross terms, every other product is one of two residues
  reg  [SUM_W-1:0] c0_reg     [0:COEFS-1];
  reg  [SUM_W-1:0] c2_reg     [0:COEFS-1];
  wire             karatsuba = op_tensor && phase_reg == 2'd2;
  reg  [COEFS*SUM_W-1:0] product;

  integer k;

  always @(*) begin
    for (k = 0; k < COEFS; k = k + 1) begin
      product[k*SUM_W+:SUM_W] = karatsuba ?
          c0_reg[k] + c2_reg[k] + cross_in[k*SUM_W+:SUM_W] : product_in[k*SUM_W+:SUM_W];
    end
  end

  wire in_ready;
  wire take = beat && en && in_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg  <= 1'b0;
      phase_reg <= 2'd0;
    end else if (take) begin
      if (!last_phase) begin
        phase_reg <= phase_reg + 2'd1;
      end else begin
        phase_reg <= 2'd0;
        step_reg  <= !last_step;
      end
    end
  end

  always @(posedge clk) begin
    if (take && word_start) begin
      op_reg         <= op_in;
      acc_in_reg     <= acc_in_in;
      two_digits_reg <= two_digits_in;
    end
    if (take && op_tensor) begin
      for (k = 0; k < COEFS; k = k + 1) begin
        if (phase_reg == 2'd0) begin
          c0_reg[k] <= product[k*SUM_W+:SUM_W];
        end
        if (phase_reg == 2'd1) begin
          c2_reg[k] <= product[k*SUM_W+:SUM_W];
        end
      end
    end
  end

  reg [WIDX_W-1:0] word_reg;

  always @(posedge clk) begin
    if (take && last_phase && last_step) begin
      word_reg <= word_reg + 1'b1;
    end
  end

  // the unit contract: residues below p < 2^31, valid op codes
  always @(*) begin
    assume (op_in != 2'd3);
    for (k = 0; k < COEFS; k = k + 1) begin
      assume (product_in[k*SUM_W+:SUM_W] <= PROD);
      assume (cross_in[k*SUM_W+:SUM_W] <= 2 * PROD);
      assume ({32'd0, add_in[k*32+:32]} <= LIM);
    end
  end

  wire [    COEFS*SUM_W-1:0] red_x;
  wire                       red_valid;
  wire [          TAG_W-1:0] red_tag;
  wire [4*32-1:0] fold_add = {fold_add_in, 32'd0};

  sm_mac_acc #(
    .LANE_GROUPS(1),
    .RED_GROUPS (1),
    .WIDX_W     (WIDX_W)
  ) u_acc (
    .clk           (clk),
    .rst_n         (rst_n),
    .en            (en),
    .in_take       (take),
    .in_ready      (in_ready),
    .in_tensor     (op_tensor),
    .in_fresh      (word_start),
    .in_close      (close),
    .in_word       (word_reg),
    .in_lane_valid (lane_valid),
    .in_lane_target(lane_target),
    .in_product    (product),
    .in_add_target (add_target),
    .in_add        (add_in),
    .red_valid     (red_valid),
    .red_x         (red_x),
    .red_tag       (red_tag)
  );

  wire              out_valid;
  wire [8*32-1:0]   out_r;
  wire [TAG_W-1:0]  out_tag;

  sm_mac_red #(
    .TAG_W(TAG_W)
  ) u_red (
    .clk      (clk),
    .rst_n    (rst_n),
    .en       (en),
    .in_valid (red_valid),
    .in_x     (red_x),
    .in_tag   (red_tag),
    .p        (p),
    .mu       (mu),
    .fold_add (fold_add),
    .fold_sub (fold_sub),
    .out_valid(out_valid),
    .out_r    (out_r),
    .out_tag  (out_tag)
  );

  // set by the first beat after a reset, which always opens a word
  reg clean_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clean_reg <= 1'b0;
    end else if (take) begin
      clean_reg <= 1'b1;
    end
  end

  wire [2:0] pend = u_acc.pend_reg;

  // reachable sums near the bound: a Karatsuba c1 at or above 2^62, and a
  // KEYIP sum of two products and the old accumulator above 2 PROD
  wire [1:0] red_acc = red_tag[TAG_W-1-:2];
  wire [SUM_W-1:0] red_first = red_x[SUM_W-1:0];

  always @(posedge clk) begin
    if (rst_n && red_valid) begin
      cover (op_reg == MAC_TENSOR && red_acc == 2'd1 && red_first[63:62] == 2'b01);
      cover (op_reg == MAC_KEYIP && red_acc == 2'd0 && red_first > 2 * PROD);
    end
  end

  genvar gk;

  generate
    for (gk = 0; gk < COEFS; gk = gk + 1) begin : g_coef
      wire [SUM_W-1:0] x = red_x[gk*SUM_W+:SUM_W];
      wire [1:0] top = x[63:62];
      wire [62:0] up = {1'b0, x[61:0]} + {31'd0, fold_add[top*32+:32]};
      wire [SUM_W-1:0] acc0 = u_acc.acc_reg[0][gk*SUM_W+:SUM_W];
      wire [SUM_W-1:0] acc1 = u_acc.acc_reg[1][gk*SUM_W+:SUM_W];
      wire [SUM_W-1:0] acc2 = u_acc.acc_reg[2][gk*SUM_W+:SUM_W];

      always @(posedge clk) begin
        if (rst_n) begin
          // the fold arm of sm_mac_red
          if (red_valid) begin
            assert (!up[62]);
          end

          // a closed sum stays within the bound until it is taken
          if (pend[0]) assert (acc0 <= BOUND);
          if (pend[1]) assert (acc1 <= BOUND);
          if (pend[2]) assert (acc2 <= BOUND);

          // word position
          if (!clean_reg) begin
            assert (word_start && pend == 3'b000);
          end
          if (!word_start) begin
            assert ((op_reg == MAC_TENSOR && !step_reg && phase_reg != 2'd3) ||
                    (op_reg == MAC_KEYIP && !phase_reg[1] && (!step_reg || two_digits_reg || acc_in_reg)));
          end
          if (op_reg == MAC_TENSOR && !word_start) begin
            assert (!pend[1]);
          end

          // partial sums within a word
          if (clean_reg && word_start) begin
            assert (acc0 <= BOUND && acc1 <= BOUND && acc2 <= BOUND);
          end
          if (op_reg == MAC_TENSOR && !step_reg && phase_reg != 2'd0) begin
            assert (acc0 == c0_reg[gk] && c0_reg[gk] <= PROD);
            assert (acc2 == ((phase_reg == 2'd2) ? c2_reg[gk] : 64'd0));
            assert (c2_reg[gk] <= PROD || phase_reg == 2'd1);
            assert (acc1 + acc0 + acc2 == 64'd0);
          end
          if (op_reg == MAC_KEYIP && !word_start) begin
            assert (acc2 == 64'd0);
            if (!step_reg || phase_reg == 2'd0) begin
              assert (acc0 <= PROD + LIM);
              assert (acc1 <= (step_reg ? PROD : 64'd0));
            end else begin
              assert (acc0 <= 2 * PROD + LIM);
              assert (acc1 <= PROD + LIM);
            end
          end
        end
      end
    end
  endgenerate

endmodule
