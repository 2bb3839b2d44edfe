// Assertions for sm_mac, bound into every instance.
module sm_mac_chk #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter ROTATION = 0
) (
    input                      clk,
    input                      rst_n,
    input                      pass_valid,
    input                      pass_ready,
    input [               1:0] pass_op,
    input [              31:0] pass_slots,
    input [               1:0] pass_ndig,
    input                      pass_acc_in,
    input [               4:0] pass_logn,
    input [              31:0] pass_p,
    input [              31:0] pass_mu,
    input [              31:0] pass_half_p,
    input [              31:0] pass_p_inv,
    input                      pass_skip_c,
    input                      pass_done,
    input                      abort,
    input                      idle,
    input [               3:0] sp_req_valid,
    input [               3:0] sp_req_ready,
    input [               3:0] sp_req_write,
    input [           4*4-1:0] sp_req_slot,
    input [4*(LOGN_MAX-3)-1:0] sp_req_word,
    input [         4*256-1:0] sp_req_wdata,
    input                      active_reg,
    input [               3:0] port_wr_accepted,
    input [      LOGN_MAX-1:0] remain_reg,
    input [               2:0] accepted_count,
    input                      skip_c_reg
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  wire accept = pass_valid && pass_ready;

  // queue head, the sequencer's duty
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_valid && !pass_ready && !abort |=> abort ||
      (pass_valid && $stable(
      pass_op
  ) && $stable(
      pass_slots
  ) && $stable(
      pass_ndig
  ) && $stable(
      pass_acc_in
  ) && $stable(
      pass_logn
  ) && $stable(
      pass_p
  ) && $stable(
      pass_mu
  ) && $stable(
      pass_half_p
  ) && $stable(
      pass_p_inv
  ) && $stable(
      pass_skip_c
  )));

  a_pass_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> pass_op <= MAC_FINISH && pass_logn >= 5'd3 && pass_logn <= 5'(LOGN_MAX) &&
               pass_p > 32'h4000_0000 && pass_p < 32'h8000_0000 &&
               (pass_op != MAC_KEYIP || pass_ndig == 2'd1 || pass_ndig == 2'd2));

  a_no_tensor :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && ROTATION != 0 |-> pass_op != MAC_TENSOR);

  a_skip_c_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && pass_skip_c |-> pass_op == MAC_FINISH);

  // a FINISH without c' never touches port 2
  a_skip_c_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_reg && skip_c_reg |-> !sp_req_valid[2]);

  // pass contract
  a_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !active_reg);

  a_no_accept_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !pass_ready);

  a_no_done_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !pass_done);

  a_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> $past(
      active_reg && port_wr_accepted != 4'b0000
  ));

  // no write beyond the total of the pass, and none outside a pass
  a_writes_within_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_wr_accepted != 4'b0000 |-> active_reg && 32'(accepted_count) <= 32'(remain_reg));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> sp_req_valid == 4'b0000);

  a_idle_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !active_reg);

  // scratchpad requests are held until granted
  generate
    for (genvar gq = 0; gq < 4; gq++) begin : g_port
      a_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
        sp_req_valid[gq] && !sp_req_ready[gq] |=>
          sp_req_valid[gq] && $stable(
          sp_req_write[gq]
      ) && $stable(
          sp_req_slot[gq*SLOT_W+:SLOT_W]
      ) && $stable(
          sp_req_word[gq*WIDX_W+:WIDX_W]
      ) && $stable(
          sp_req_wdata[gq*WORD_W+:WORD_W]
      ));
    end
  endgenerate

endmodule

bind sm_mac sm_mac_chk #(
    .LOGN_MAX   (LOGN_MAX),
    .L_MAX      (L_MAX),
    .BUTTERFLIES(BUTTERFLIES),
    .ROTATION   (ROTATION)
) u_sm_mac_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pass_valid      (pass_valid),
    .pass_ready      (pass_ready),
    .pass_op         (pass_op),
    .pass_slots      (pass_slots),
    .pass_ndig       (pass_ndig),
    .pass_acc_in     (pass_acc_in),
    .pass_logn       (pass_logn),
    .pass_p          (pass_p),
    .pass_mu         (pass_mu),
    .pass_half_p     (pass_half_p),
    .pass_p_inv      (pass_p_inv),
    .pass_skip_c     (pass_skip_c),
    .pass_done       (pass_done),
    .abort           (abort),
    .idle            (idle),
    .sp_req_valid    (sp_req_valid),
    .sp_req_ready    (sp_req_ready),
    .sp_req_write    (sp_req_write),
    .sp_req_slot     (sp_req_slot),
    .sp_req_word     (sp_req_word),
    .sp_req_wdata    (sp_req_wdata),
    .active_reg      (active_reg),
    .port_wr_accepted(port_wr_accepted),
    .remain_reg      (remain_reg),
    .accepted_count  (accepted_count),
    .skip_c_reg      (skip_c_reg)
);
