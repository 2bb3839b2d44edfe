// One sm_modred checked per multiplier group, for the top-level testbench.
// Checking every reducer there slowed the mulrelin_l1 case of the default
// build by about 12 %, so the unit benches check the rest.

bind sm_ntt_datapath sm_modred_chk #(
    .P_W(31)
) u_butterfly0_modred_chk (
    .clk      (g_unit[0].u_butterfly.u_mul.u_red.clk),
    .rst_n    (g_unit[0].u_butterfly.u_mul.u_red.rst_n),
    .en       (g_unit[0].u_butterfly.u_mul.u_red.en),
    .in_valid (g_unit[0].u_butterfly.u_mul.u_red.in_valid),
    .in_x     (g_unit[0].u_butterfly.u_mul.u_red.in_x),
    .in_p     (g_unit[0].u_butterfly.u_mul.u_red.in_p),
    .in_mu    (g_unit[0].u_butterfly.u_mul.u_red.in_mu),
    .out_valid(g_unit[0].u_butterfly.u_mul.u_red.out_valid),
    .out_r    (g_unit[0].u_butterfly.u_mul.u_red.out_r)
);

bind sm_ntt_twiddle sm_modred_chk #(
    .P_W(31)
) u_twiddle0_modred_chk (
    .clk      (g_unit[0].u_mul.u_red.clk),
    .rst_n    (g_unit[0].u_mul.u_red.rst_n),
    .en       (g_unit[0].u_mul.u_red.en),
    .in_valid (g_unit[0].u_mul.u_red.in_valid),
    .in_x     (g_unit[0].u_mul.u_red.in_x),
    .in_p     (g_unit[0].u_mul.u_red.in_p),
    .in_mu    (g_unit[0].u_mul.u_red.in_mu),
    .out_valid(g_unit[0].u_mul.u_red.out_valid),
    .out_r    (g_unit[0].u_mul.u_red.out_r)
);

bind sm_ntt_seed sm_modred_chk #(
    .P_W(31)
) u_seed_modred_chk (
    .clk      (u_mul.u_red.clk),
    .rst_n    (u_mul.u_red.rst_n),
    .en       (u_mul.u_red.en),
    .in_valid (u_mul.u_red.in_valid),
    .in_x     (u_mul.u_red.in_x),
    .in_p     (u_mul.u_red.in_p),
    .in_mu    (u_mul.u_red.in_mu),
    .out_valid(u_mul.u_red.out_valid),
    .out_r    (u_mul.u_red.out_r)
);

bind sm_bconv_in sm_modred_chk #(
    .P_W(31)
) u_lane0_modred_chk (
    .clk      (g_lane[0].u_pre.u_red.clk),
    .rst_n    (g_lane[0].u_pre.u_red.rst_n),
    .en       (g_lane[0].u_pre.u_red.en),
    .in_valid (g_lane[0].u_pre.u_red.in_valid),
    .in_x     (g_lane[0].u_pre.u_red.in_x),
    .in_p     (g_lane[0].u_pre.u_red.in_p),
    .in_mu    (g_lane[0].u_pre.u_red.in_mu),
    .out_valid(g_lane[0].u_pre.u_red.out_valid),
    .out_r    (g_lane[0].u_pre.u_red.out_r)
);
