// Assertions for the lazy accumulators of sm_mac, bound into every sm_mac_acc.
module sm_mac_acc_chk #(
    parameter RED_GROUPS = 2
) (
    input                       clk,
    input                       rst_n,
    input                       en,
    input                       in_take,
    input                       in_ready,
    input [                2:0] in_close,
    input [                2:0] pend_reg,
    input [                2:0] issue,
    input [           8*64-1:0] acc0,
    input [           8*64-1:0] acc1,
    input [           8*64-1:0] acc2,
    input [     RED_GROUPS-1:0] slot_valid,
    input [                1:0] slot_acc0,
    input [                1:0] slot_acc1,
    input [     RED_GROUPS-1:0] red_valid,
    input [RED_GROUPS*8*64-1:0] red_x
);

  // largest closed sum, two products of residues below 2^31 - 1 plus a residue
  localparam [63:0] SUM_MAX = 64'h7FFF_FFFC_8000_0006;

  // a beat enters only when no sum is left pending
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_take |-> in_ready);

  // a pending sum keeps its value until a reducer takes it
  a_pending_stable0 :
  assert property (@(posedge clk) disable iff (!rst_n) pend_reg[0] && !issue[0] |=> $stable(acc0));
  a_pending_stable1 :
  assert property (@(posedge clk) disable iff (!rst_n) pend_reg[1] && !issue[1] |=> $stable(acc1));
  a_pending_stable2 :
  assert property (@(posedge clk) disable iff (!rst_n) pend_reg[2] && !issue[2] |=> $stable(acc2));

  // a sum is closed only once until it is taken
  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_take |-> (in_close & pend_reg & ~issue) == 3'b000);

  // issue only what is pending, only while the reducers advance
  a_issue_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (issue & ~pend_reg) == 3'b000);

  a_issue_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) !en |-> issue == 3'b000);

  if (RED_GROUPS > 1) begin : g_two
    a_issue_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid[1] |-> slot_valid[0] && slot_acc0 != slot_acc1);
  end

  // no sum handed to a reducer reaches the fold arm of sm_mac_red
  genvar g, k;
  for (g = 0; g < RED_GROUPS; g = g + 1) begin : g_group
    for (k = 0; k < 8; k = k + 1) begin : g_coef
      a_sum_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        red_valid[g] |-> red_x[(g*8+k)*64+:64] <= SUM_MAX);
    end
  end

endmodule

bind sm_mac_acc sm_mac_acc_chk #(
    .RED_GROUPS(RED_GROUPS)
) u_sm_mac_acc_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .en        (en),
    .in_take   (in_take),
    .in_ready  (in_ready),
    .in_close  (in_close),
    .pend_reg  (pend_reg),
    .issue     (issue),
    .acc0      (acc_reg[0]),
    .acc1      (acc_reg[1]),
    .acc2      (acc_reg[2]),
    .slot_valid(slot_valid),
    .slot_acc0 (slot_acc[0]),
    .slot_acc1 (slot_acc[RED_GROUPS-1]),
    .red_valid (red_valid),
    .red_x     (red_x)
);
