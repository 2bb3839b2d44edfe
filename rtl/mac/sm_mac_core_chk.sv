// Assertions for the sm_mac datapath, bound into every sm_mac_core.
module sm_mac_core_chk #(
    parameter LOGN_MAX   = 14,
    parameter RED_GROUPS = 2
) (
    input                      clk,
    input                      rst_n,
    input                      flush,
    input                      start,
    input                      en,
    input                      en_front,
    input                      fold_ready,
    input [              31:0] p,
    input [               3:0] rsp_pop,
    input [         4*256-1:0] rsp_data,
    input                      b0_valid_reg,
    input                      s1_valid_reg,
    input                      op_valid_reg,
    input                      m_valid_reg,
    input [    RED_GROUPS-1:0] red_valid,
    input [    RED_GROUPS-1:0] out_valid,
    input [RED_GROUPS*256-1:0] out_data,
    input [               3:0] wr_valid,
    input [               3:0] wr_ready,
    input [           4*4-1:0] wr_slot,
    input [4*(LOGN_MAX-3)-1:0] wr_word,
    input [         4*256-1:0] wr_data
);

  localparam WIDX_W = LOGN_MAX - 3;

  function automatic bit word_below(logic [255:0] word, logic [31:0] m);
    for (int k = 0; k < 8; k++) begin
      if (word[k*32+:32] >= m) return 1'b0;
    end
    return 1'b1;
  endfunction

  // operands are residues, which also keeps the Karatsuba sums within 32 bits
  generate
    for (genvar gq = 0; gq < 4; gq++) begin : g_operand
      a_operand_below_p :
      assert property (@(posedge clk) disable iff (!rst_n || flush) rsp_pop[gq] |-> word_below(
          rsp_data[gq*256+:256], p
      ));
    end
  endgenerate

  // every reduced word is a residue
  generate
    for (genvar gr = 0; gr < RED_GROUPS; gr++) begin : g_result
      a_result_below_p :
      assert property (@(posedge clk) disable iff (!rst_n || flush) out_valid[gr] |-> word_below(
          out_data[gr*256+:256], p
      ));
    end
  endgenerate

  // the fold constants of the pass are complete before the first reduction
  a_fold_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) red_valid != '0 |-> fold_ready);

  // a new pass finds the datapath empty
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    start |-> !s1_valid_reg && !op_valid_reg && !m_valid_reg &&
              red_valid == '0 && out_valid == '0 && wr_valid == '0);

  a_front_behind_back :
  assert property (@(posedge clk) disable iff (!rst_n || flush) en_front |-> en);

  // a write offered to a full queue is held unchanged
  generate
    for (genvar gq = 0; gq < 4; gq++) begin : g_write
      a_write_hold :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
        wr_valid[gq] && !wr_ready[gq] |=>
          wr_valid[gq] && $stable(
          wr_slot[gq*4+:4]
      ) && $stable(
          wr_word[gq*WIDX_W+:WIDX_W]
      ) && $stable(
          wr_data[gq*256+:256]
      ));
    end
  endgenerate

endmodule

bind sm_mac_core sm_mac_core_chk #(
    .LOGN_MAX  (LOGN_MAX),
    .RED_GROUPS(RED_GROUPS)
) u_sm_mac_core_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .start       (start),
    .en          (en),
    .en_front    (en_front),
    .fold_ready  (fold_ready),
    .p           (p),
    .rsp_pop     (rsp_pop),
    .rsp_data    (rsp_data),
    .s1_valid_reg(s1_valid_reg),
    .op_valid_reg(op_valid_reg),
    .m_valid_reg (m_valid_reg),
    .red_valid   (red_valid),
    .out_valid   (out_valid),
    .out_data    (out_data),
    .wr_valid    (wr_valid),
    .wr_ready    (wr_ready),
    .wr_slot     (wr_slot),
    .wr_word     (wr_word),
    .wr_data     (wr_data)
);
