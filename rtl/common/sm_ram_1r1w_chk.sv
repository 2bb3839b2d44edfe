// Assertion of sm_ram_1r1w: no read of the word written in the same cycle
module sm_ram_1r1w_chk #(
    parameter ADDR_W = 5
) (
    input              clk,
    input              we,
    input [ADDR_W-1:0] waddr,
    input              re,
    input [ADDR_W-1:0] raddr
);

  a_no_collision :
  assert property (@(posedge clk) we && re |-> waddr != raddr);

  c_both :
  cover property (@(posedge clk) we && re);

endmodule

bind sm_ram_1r1w sm_ram_1r1w_chk #(
    .ADDR_W(ADDR_W)
) u_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);
