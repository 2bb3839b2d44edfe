// Multiply-accumulate unit for the TENSOR, KEYIP and FINISH limb passes.
// A pass is latched from the queue head, each of the four scratchpad ports
// walks its own read sequence over the words of the pass, and sm_mac_core
// matches the operands of a word, computes and hands the results back to the
// ports as writes. The pass is done when its last write has been accepted.
// We run one pass at a time, so the next one is accepted once the previous is
// done and the datapath is empty.
module sm_mac #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    // 1 leaves TENSOR out, for the rotation engine
    parameter ROTATION = 0,
    // common unit parameter, no address lives here
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input clk,
    input rst_n,

    // pass queue head from sm_seq
    input            pass_valid,
    output           pass_ready,
    input  [    1:0] pass_op,
    input  [8*4-1:0] pass_slots,
    input  [    1:0] pass_ndig,
    input            pass_acc_in,
    input  [    4:0] pass_logn,
    input  [   31:0] pass_p,
    input  [   31:0] pass_mu,
    input  [   31:0] pass_half_p,
    input  [   31:0] pass_p_inv,
    input            pass_skip_c,
    output           pass_done,
    // port name fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input            abort,
    /* verilator lint_on SYMRSVDWORD */
    output           idle,

    // scratchpad client ports 2 to 5
    output [               3:0] sp_req_valid,
    input  [               3:0] sp_req_ready,
    output [               3:0] sp_req_write,
    output [           4*4-1:0] sp_req_slot,
    output [4*(LOGN_MAX-3)-1:0] sp_req_word,
    output [         4*256-1:0] sp_req_wdata,
    input  [               3:0] sp_rd_valid,
    input  [         4*256-1:0] sp_rd_data
);

  // The shared definitions carry constants and helpers this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = 4;
  localparam REMAIN_W = WIDX_W + 3;

  integer q;

  // pass registers
  reg active_reg;
  reg start_reg;
  reg done_reg;
  reg [MAC_OP_W-1:0] op_reg;
  reg [MAC_SLOTS*SLOT_W-1:0] slots_reg;
  reg two_digits_reg;
  reg acc_in_reg;
  reg skip_c_reg;
  reg [WIDX_W-1:0] last_word_reg;
  reg [REMAIN_W-1:0] remain_reg;
  reg [COEF_W-1:0] p_reg;
  reg [COEF_W-1:0] mu_reg;
  reg [COEF_W-1:0] half_p_reg;
  reg [COEF_W-1:0] p_inv_reg;

  wire [PORTS-1:0] port_busy;
  wire [PORTS-1:0] port_wr_accepted;
  wire any_busy = |port_busy;
  wire flush = abort && !any_busy;
  wire accept = pass_valid && pass_ready;

  // words of the pass and writes per word
  wire [WIDX_W-1:0] pass_last_word = ~({WIDX_W{1'b1}} << (pass_logn - 5'd3));
  wire [REMAIN_W-1:0] pass_words = {2'b00, pass_last_word} + 1'b1;
  wire [REMAIN_W-1:0] pass_writes = (pass_op == MAC_TENSOR) ? pass_words + (pass_words << 1) :
                                    (pass_op == MAC_KEYIP) ? pass_words << 1 : pass_words;

  reg [2:0] accepted_count;

  always @(*) begin
    accepted_count = 3'd0;
    for (q = 0; q < PORTS; q = q + 1) begin
      accepted_count = accepted_count + {2'b00, port_wr_accepted[q]};
    end
  end

  wire [REMAIN_W-1:0] remain_next = remain_reg - {{(REMAIN_W - 3) {1'b0}}, accepted_count};
  wire last_write = active_reg && accepted_count != 3'd0 && remain_next == {REMAIN_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      start_reg  <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      start_reg <= accept;
      done_reg  <= last_write;
      if (accept) begin
        active_reg <= 1'b1;
      end else if (last_write) begin
        active_reg <= 1'b0;
      end
    end
  end

  // reset, so that a build with the flag tied low keeps no trace of it
  always @(posedge clk) begin
    if (!rst_n) begin
      skip_c_reg <= 1'b0;
    end else if (accept) begin
      skip_c_reg <= pass_skip_c && pass_op == MAC_FINISH;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      op_reg         <= pass_op;
      slots_reg      <= pass_slots;
      two_digits_reg <= pass_ndig == 2'd2;
      acc_in_reg     <= pass_acc_in;
      last_word_reg  <= pass_last_word;
      remain_reg     <= pass_writes;
      p_reg          <= pass_p;
      mu_reg         <= pass_mu;
      half_p_reg     <= pass_half_p;
      p_inv_reg      <= pass_p_inv;
    end else if (active_reg) begin
      remain_reg <= remain_next;
    end
  end

  // read plan: port q reads one operand per step
  //   TENSOR  a0, a1, b0, b1
  //   FINISH  acc, conv, cprime, or only acc and conv with skip_c
  //   KEYIP   ports 0-2 read ext, key0, key1 of digit 0 then digit 1, port 3
  //           reads acc0 then acc1 when the pass accumulates
  wire op_tensor = (ROTATION == 0) && op_reg == MAC_TENSOR;
  wire op_keyip = op_reg == MAC_KEYIP;
  wire two_steps = op_keyip && (two_digits_reg || acc_in_reg);

  reg [1:0] rd_steps[0:PORTS-1];
  reg [SLOT_W-1:0] rd_slot0[0:PORTS-1];
  reg [SLOT_W-1:0] rd_slot1[0:PORTS-1];
  reg [PORTS-1:0] need0;
  reg [PORTS-1:0] need1;

  always @(*) begin
    for (q = 0; q < PORTS - 1; q = q + 1) begin
      rd_steps[q] = (op_keyip && two_digits_reg) ? 2'b11 : 2'b01;
      rd_slot0[q] = slots_reg[q*SLOT_W+:SLOT_W];
      rd_slot1[q] = slots_reg[(q+3)*SLOT_W+:SLOT_W];
    end
    if (skip_c_reg) begin
      rd_steps[2] = 2'b00;
    end
    rd_steps[3] = op_tensor ? 2'b01 : (op_keyip && acc_in_reg) ? 2'b11 : 2'b00;
    rd_slot0[3] = op_tensor ? slots_reg[3*SLOT_W+:SLOT_W] : slots_reg[6*SLOT_W+:SLOT_W];
    rd_slot1[3] = slots_reg[7*SLOT_W+:SLOT_W];
    for (q = 0; q < PORTS; q = q + 1) begin
      need0[q] = rd_steps[q][0];
      need1[q] = rd_steps[q][1];
    end
  end

  // ports
  wire [PORTS-1:0] rsp_valid;
  wire [PORTS-1:0] rsp_pop;
  wire [PORTS*WORD_W-1:0] rsp_data;
  wire [PORTS-1:0] wr_valid;
  wire [PORTS-1:0] wr_ready;
  wire [PORTS*SLOT_W-1:0] wr_slot;
  wire [PORTS*WIDX_W-1:0] wr_word;
  wire [PORTS*WORD_W-1:0] wr_data;

  // The core adds port 2 as c' unconditionally, so a FINISH without c' gets
  // a zero word there. Port 2 issues no read in that pass.
  wire [PORTS*WORD_W-1:0] core_rsp_data = {
    rsp_data[3*WORD_W+:WORD_W],
    skip_c_reg ? {WORD_W{1'b0}} : rsp_data[2*WORD_W+:WORD_W],
    rsp_data[0+:2*WORD_W]
  };

  genvar gq;

  generate
    for (gq = 0; gq < PORTS; gq = gq + 1) begin : g_port
      sm_mac_port #(
          .LOGN_MAX   (LOGN_MAX),
          .L_MAX      (L_MAX),
          .BUTTERFLIES(BUTTERFLIES)
      ) u_port (
          .clk         (clk),
          .rst_n       (rst_n),
          .flush       (flush),
          .stop        (abort),
          .start       (start_reg),
          .rd_steps    (rd_steps[gq]),
          .rd_slot0    (rd_slot0[gq]),
          .rd_slot1    (rd_slot1[gq]),
          .last_word   (last_word_reg),
          .wr_valid    (wr_valid[gq]),
          .wr_ready    (wr_ready[gq]),
          .wr_slot     (wr_slot[gq*SLOT_W+:SLOT_W]),
          .wr_word     (wr_word[gq*WIDX_W+:WIDX_W]),
          .wr_data     (wr_data[gq*WORD_W+:WORD_W]),
          .rsp_valid   (rsp_valid[gq]),
          .rsp_pop     (rsp_pop[gq]),
          .rsp_data    (rsp_data[gq*WORD_W+:WORD_W]),
          .sp_req_valid(sp_req_valid[gq]),
          .sp_req_ready(sp_req_ready[gq]),
          .sp_req_write(sp_req_write[gq]),
          .sp_req_slot (sp_req_slot[gq*SLOT_W+:SLOT_W]),
          .sp_req_word (sp_req_word[gq*WIDX_W+:WIDX_W]),
          .sp_req_wdata(sp_req_wdata[gq*WORD_W+:WORD_W]),
          .sp_rd_valid (sp_rd_valid[gq]),
          .sp_rd_data  (sp_rd_data[gq*WORD_W+:WORD_W]),
          .wr_accepted (port_wr_accepted[gq]),
          .busy        (port_busy[gq])
      );
    end
  endgenerate

  sm_mac_core #(
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .BUTTERFLIES(BUTTERFLIES),
      .ROTATION   (ROTATION)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .run       (active_reg && !abort),
      .start     (start_reg),
      .op        (op_reg),
      .acc_in    (acc_in_reg),
      .two_digits(two_digits_reg),
      .two_steps (two_steps),
      .need0     (need0),
      .need1     (need1),
      .slots     (slots_reg),
      .p         (p_reg),
      .mu        (mu_reg),
      .half_p    (half_p_reg),
      .p_inv     (p_inv_reg),
      .rsp_valid (rsp_valid),
      .rsp_data  (core_rsp_data),
      .rsp_pop   (rsp_pop),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_slot   (wr_slot),
      .wr_word   (wr_word),
      .wr_data   (wr_data)
  );

  assign pass_ready = !active_reg && !abort;
  assign pass_done = done_reg && !abort;
  assign idle = !active_reg && !any_busy;

endmodule
