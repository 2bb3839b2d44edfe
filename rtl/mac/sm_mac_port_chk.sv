// Assertions for the queues of one sm_mac scratchpad port.
module sm_mac_port_chk #(
    parameter RSP_DEPTH = 4,
    parameter CREDIT_W  = 3,
    parameter COUNT_W   = 3
) (
    input                clk,
    input                rst_n,
    input                flush,
    input                stop,
    input                sp_rd_valid,
    input                rsp_in_ready,
    input [CREDIT_W-1:0] inflight_reg,
    input [ COUNT_W-1:0] rsp_count,
    input                sp_req_valid,
    input                load_read,
    input                load_write
);

  // read data always finds room, because reads are issued against credit
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) sp_rd_valid |-> rsp_in_ready);

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sp_rd_valid |-> inflight_reg != '0);

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(inflight_reg) + 32'(rsp_count) <= RSP_DEPTH);

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush |-> !sp_req_valid && inflight_reg == '0);

  a_stop_no_load :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !load_read && !load_write);

endmodule

bind sm_mac_port sm_mac_port_chk #(
    .RSP_DEPTH(RSP_DEPTH),
    .CREDIT_W (CREDIT_W),
    .COUNT_W  (RSP_DEPTH_LOG2 + 1)
) u_sm_mac_port_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .stop        (stop),
    .sp_rd_valid (sp_rd_valid),
    .rsp_in_ready(rsp_in_ready),
    .inflight_reg(inflight_reg),
    .rsp_count   (rsp_count),
    .sp_req_valid(sp_req_valid),
    .load_read   (load_read),
    .load_write  (load_write)
);
