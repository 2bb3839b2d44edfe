// sm_bconv_ctl against its mutant copy, both started from one power-up state.
// The registers of the two copies are asserted equal, so the proof is inductive.
module sm_bconv_ctl_equiv (
    input         clk,
    input         rst_in,
    input         flush,
    input         accept,
    input  [ 2:0] pass_kind,
    input  [ 2:0] pass_digit,
    input  [12:0] pass_dir,
    input  [ 4:0] pass_logn,
    input         all_stored,
    input  [31:0] crd_data,
    input  [31:0] tbl_p,
    input  [31:0] tbl_mu,
    input  [31:0] tbl_half_p
);

  localparam OUTPUT_W = 344;
  localparam IN_ENTRIES = 16;
  localparam OUT_ENTRIES = 20;
  localparam CONST_RD_LAT = 2;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DIR = 4'd1;
  localparam [3:0] ST_DIR_WAIT = 4'd2;

  // every register of the module apart from the entry tables and the offset pipe
`define SM_BCONV_CTL_REGS(u) { \
    u.state_reg, u.pass_done_reg, u.kind_reg, u.shift_reg, u.block_reg, u.n_reg, u.nout_reg, \
    u.raw_reg, u.round_reg, u.pconv_reg, u.steps_reg, u.gap_reg, u.pairs_reg, \
    u.tile_words_reg, u.tile_words_last_reg, u.group_last_reg, u.tile_out_last_reg, \
    u.const_end_reg, u.out_off_reg, u.crd_valid_reg, u.crd_addr_reg, u.crd_off_reg, \
    u.crd_pipe_valid_reg, u.crd_pipe_dir_reg, u.const_m_reg, u.const_i_reg, \
    u.tbl_entry_reg, u.tbl_cnt_reg, u.tbl_req_valid_reg, u.tbl_req_out_reg, u.tbl_req_idx_reg, \
    u.tbl_pipe_valid_reg, u.tbl_pipe_out_reg, u.tbl_pipe_idx_reg, \
    u.in_ld_valid_reg, u.in_ld_idx_reg, u.in_ld_field_reg, u.in_ld_data_reg, \
    u.pe_ld_valid_reg, u.pe_ld_pe_reg, u.pe_ld_idx_reg, u.pe_ld_data_reg, \
    u.scale_ld_valid_reg, u.scale_ld_is_c_reg, u.scale_ld_m_reg, u.scale_ld_data_reg, \
    u.scale_ld_mu_reg, u.prime_valid_reg, u.prime_idx_reg, u.prime_p_reg, u.prime_mu_reg, \
    u.prime_half_reg}

  // reset in the first cycle, free afterwards
  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  wire rst_n = !init_reg && !rst_in;

  wire [OUTPUT_W-1:0] gold_out;
  wire [OUTPUT_W-1:0] gate_out;

  sm_bconv_ctl u_gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .accept             (accept),
      .pass_kind          (pass_kind),
      .pass_digit         (pass_digit),
      .pass_dir           (pass_dir),
      .pass_logn          (pass_logn),
      .all_stored         (all_stored),
      .pass_done          (gold_out[0]),
      .ctl_idle           (gold_out[1]),
      .crd_valid          (gold_out[2]),
      .crd_addr           (gold_out[15:3]),
      .crd_data           (crd_data),
      .tbl_entry          (gold_out[20:16]),
      .tbl_p              (tbl_p),
      .tbl_mu             (tbl_mu),
      .tbl_half_p         (tbl_half_p),
      .stream             (gold_out[21]),
      .run                (gold_out[22]),
      .tiles_init         (gold_out[23]),
      .cfg_n              (gold_out[28:24]),
      .cfg_nout           (gold_out[33:29]),
      .cfg_raw            (gold_out[34]),
      .cfg_round          (gold_out[35]),
      .cfg_steps          (gold_out[41:36]),
      .cfg_gap            (gold_out[47:42]),
      .cfg_pairs          (gold_out[52:48]),
      .cfg_shift          (gold_out[55:53]),
      .cfg_tile_words     (gold_out[66:56]),
      .cfg_tile_words_last(gold_out[72:67]),
      .cfg_group_last     (gold_out[79:73]),
      .cfg_tile_out_last  (gold_out[90:80]),
      .in_ld_valid        (gold_out[91]),
      .in_ld_idx          (gold_out[95:92]),
      .in_ld_field        (gold_out[97:96]),
      .in_ld_data         (gold_out[129:98]),
      .prime_valid        (gold_out[130]),
      .prime_idx          (gold_out[134:131]),
      .prime_p            (gold_out[166:135]),
      .prime_mu           (gold_out[198:167]),
      .prime_half         (gold_out[230:199]),
      .pe_ld_valid        (gold_out[231]),
      .pe_ld_pe           (gold_out[236:232]),
      .pe_ld_idx          (gold_out[240:237]),
      .pe_ld_data         (gold_out[272:241]),
      .scale_ld_valid     (gold_out[273]),
      .scale_ld_is_c      (gold_out[274]),
      .scale_ld_m         (gold_out[279:275]),
      .scale_ld_data      (gold_out[311:280]),
      .scale_ld_mu        (gold_out[343:312])
  );

  sm_bconv_ctl_mutant u_gate (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .accept             (accept),
      .pass_kind          (pass_kind),
      .pass_digit         (pass_digit),
      .pass_dir           (pass_dir),
      .pass_logn          (pass_logn),
      .all_stored         (all_stored),
      .pass_done          (gate_out[0]),
      .ctl_idle           (gate_out[1]),
      .crd_valid          (gate_out[2]),
      .crd_addr           (gate_out[15:3]),
      .crd_data           (crd_data),
      .tbl_entry          (gate_out[20:16]),
      .tbl_p              (tbl_p),
      .tbl_mu             (tbl_mu),
      .tbl_half_p         (tbl_half_p),
      .stream             (gate_out[21]),
      .run                (gate_out[22]),
      .tiles_init         (gate_out[23]),
      .cfg_n              (gate_out[28:24]),
      .cfg_nout           (gate_out[33:29]),
      .cfg_raw            (gate_out[34]),
      .cfg_round          (gate_out[35]),
      .cfg_steps          (gate_out[41:36]),
      .cfg_gap            (gate_out[47:42]),
      .cfg_pairs          (gate_out[52:48]),
      .cfg_shift          (gate_out[55:53]),
      .cfg_tile_words     (gate_out[66:56]),
      .cfg_tile_words_last(gate_out[72:67]),
      .cfg_group_last     (gate_out[79:73]),
      .cfg_tile_out_last  (gate_out[90:80]),
      .in_ld_valid        (gate_out[91]),
      .in_ld_idx          (gate_out[95:92]),
      .in_ld_field        (gate_out[97:96]),
      .in_ld_data         (gate_out[129:98]),
      .prime_valid        (gate_out[130]),
      .prime_idx          (gate_out[134:131]),
      .prime_p            (gate_out[166:135]),
      .prime_mu           (gate_out[198:167]),
      .prime_half         (gate_out[230:199]),
      .pe_ld_valid        (gate_out[231]),
      .pe_ld_pe           (gate_out[236:232]),
      .pe_ld_idx          (gate_out[240:237]),
      .pe_ld_data         (gate_out[272:241]),
      .scale_ld_valid     (gate_out[273]),
      .scale_ld_is_c      (gate_out[274]),
      .scale_ld_m         (gate_out[279:275]),
      .scale_ld_data      (gate_out[311:280]),
      .scale_ld_mu        (gate_out[343:312])
  );

  wire regs_equal = `SM_BCONV_CTL_REGS(u_gold) == `SM_BCONV_CTL_REGS(u_gate);

  reg tables_equal;
  integer k;

  always @(*) begin
    tables_equal = 1'b1;
    for (k = 0; k < IN_ENTRIES; k = k + 1) begin
      if (u_gold.in_entry_reg[k] != u_gate.in_entry_reg[k]) tables_equal = 1'b0;
    end
    for (k = 0; k < OUT_ENTRIES; k = k + 1) begin
      if (u_gold.out_entry_reg[k] != u_gate.out_entry_reg[k]) tables_equal = 1'b0;
    end
    for (k = 0; k < CONST_RD_LAT; k = k + 1) begin
      if (u_gold.crd_pipe_off_reg[k] != u_gate.crd_pipe_off_reg[k]) tables_equal = 1'b0;
    end
  end

  // one power-up state for both copies
  always @(*) begin
    if (init_reg) begin
      assume (regs_equal);
      assume (tables_equal);
    end
  end

  // Reachable states of the read pipe, from the first reset on. No constant
  // read is issued in ST_IDLE, so in ST_DIR_WAIT the directory read is the
  // only one in flight, and the valid and directory pipes agree there even
  // though the directory pipe is not reset. Only where they disagree in
  // ST_DIR_WAIT could the mutant take another branch.
  wire [3:0] state = u_gold.state_reg;
  wire crd_valid = u_gold.crd_valid_reg;
  wire [CONST_RD_LAT-1:0] pipe_valid = u_gold.crd_pipe_valid_reg;
  wire [CONST_RD_LAT-1:0] pipe_dir = u_gold.crd_pipe_dir_reg;

  always @(*) begin
    assert (gold_out == gate_out);
    assert (regs_equal);
    assert (tables_equal);
    if (!init_reg) begin
      if (state == ST_IDLE) assert (!crd_valid);
      if (state == ST_DIR) assert (crd_valid && !pipe_valid[0] && !pipe_dir[0]);
      if (state == ST_DIR_WAIT) begin
        assert (!crd_valid && pipe_valid == pipe_dir && pipe_valid != {CONST_RD_LAT{1'b0}});
      end
    end
  end

endmodule
