// Beats of sm_mac_core at one lane group against the schedule of mac_fold.
module sm_mac_sched_prop (
  input              clk,
  input              rst_in,
  input              flush,
  input              run,
  input              start,
  input  [      1:0] op_in,
  input              acc_in_in,
  input              two_digits_in,
  input  [     31:0] slots,
  input  [     31:0] p,
  input  [     31:0] mu,
  input  [     31:0] half_p,
  input  [     31:0] p_inv,
  input  [      3:0] rsp_valid,
  input  [4*256-1:0] rsp_data,
  input  [      3:0] wr_ready
);

  localparam [1:0] MAC_TENSOR = 2'd0;
  localparam [1:0] MAC_KEYIP = 2'd1;

  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  wire rst_n = !init_reg && !rst_in;

  // pass configuration, loaded with start as sm_mac loads it on accept
  reg [1:0] op_reg;
  reg       acc_in_reg;
  reg       two_digits_reg;
  reg       loaded_reg;

  always @(posedge clk) begin
    if (start) begin
      op_reg         <= op_in;
      acc_in_reg     <= acc_in_in;
      two_digits_reg <= two_digits_in;
    end
    if (!rst_n || flush) begin
      loaded_reg <= 1'b0;
    end else if (start) begin
      loaded_reg <= 1'b1;
    end
  end

  wire [1:0] op = start ? op_in : op_reg;
  wire acc_in = start ? acc_in_in : acc_in_reg;
  wire two_digits = start ? two_digits_in : two_digits_reg;
  wire op_tensor = op == MAC_TENSOR;
  wire op_keyip = op == MAC_KEYIP;
  wire two_steps = op_keyip && (two_digits || acc_in);

  // read plan of sm_mac
  reg [3:0] need0;
  reg [3:0] need1;

  always @(*) begin
    need0 = {op_tensor || (op_keyip && acc_in), 3'b111};
    need1 = {op_keyip && acc_in, {3{op_keyip && two_digits}}};
  end

  wire empty = !u_core.s1_valid_reg && !u_core.op_valid_reg && !u_core.m_valid_reg &&
               u_core.red_valid == 1'b0 && u_core.out_valid == 1'b0 && u_core.wr_valid == 4'b0000;

  always @(*) begin
    assume (op_in != 2'd3);
    // the port queues of a pass receive their first word after accept, so
    // no operand is ready in the start cycle
    if (start) begin
      assume (empty && rst_n && !flush && rsp_valid == 4'b0000);
    end
    if (run) begin
      assume (loaded_reg || start);
    end
  end

  sm_mac_core #(
    .LOGN_MAX   (12),
    .L_MAX      (2),
    .BUTTERFLIES(4)
  ) u_core (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .run       (run),
    .start     (start),
    .op        (op),
    .acc_in    (acc_in),
    .two_digits(two_digits),
    .two_steps (two_steps),
    .need0     (need0),
    .need1     (need1),
    .slots     (slots),
    .p         (p),
    .mu        (mu),
    .half_p    (half_p),
    .p_inv     (p_inv),
    .rsp_valid (rsp_valid),
    .rsp_data  (rsp_data),
    .rsp_pop   (),
    .wr_valid  (),
    .wr_ready  (wr_ready),
    .wr_slot   (),
    .wr_word   (),
    .wr_data   ()
  );

  // word position of the next beat into the sums
  reg       step_reg;
  reg [1:0] phase_reg;

  wire [1:0] phases = op_tensor ? 2'd3 : op_keyip ? 2'd2 : 2'd1;
  wire last_phase = phase_reg == phases - 2'd1;
  wire last_step = step_reg || !two_steps;
  wire take = u_core.u_acc.in_take;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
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

  always @(posedge clk) begin
    if (rst_n && !flush && take) begin
      assert (!start);
      assert (u_core.u_acc.in_fresh == (!step_reg && phase_reg == 2'd0));
      assert (u_core.u_acc.in_tensor == op_tensor);
      assert (u_core.u_acc.in_close == close);
      assert (u_core.u_acc.in_add_target == add_target);
      assert (u_core.u_acc.in_lane_valid == lane_valid);
      if (lane_valid) begin
        assert (u_core.u_acc.in_lane_target == lane_target);
      end
    end
  end

  // a pass ends with its last word, so a new one finds no word open
  always @(*) begin
    if (start) begin
      assume (!step_reg && phase_reg == 2'd0);
    end
  end

endmodule
