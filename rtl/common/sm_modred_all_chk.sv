// Every sm_modred checked, for the unit benches.
bind sm_modred sm_modred_chk #(
    .P_W(P_W)
) u_sm_modred_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .en       (en),
    .in_valid (in_valid),
    .in_x     (in_x),
    .in_p     (in_p),
    .in_mu    (in_mu),
    .out_valid(out_valid),
    .out_r    (out_r)
);
