// Assertions for sm_cmd, bound into every instance.
module sm_cmd_chk #(
    parameter AXI_ADDR_W = 40
) (
    input clk,
    input rst_n,

    // register slave
    input [15:0] s_axil_awaddr,
    input        s_axil_awvalid,
    input        s_axil_awready,
    input [31:0] s_axil_wdata,
    input        s_axil_wvalid,
    input        s_axil_wready,
    input        s_axil_bvalid,
    input        s_axil_bready,
    input [ 1:0] s_axil_bresp,
    input [15:0] s_axil_araddr,
    input        s_axil_arvalid,
    input        s_axil_arready,
    input        s_axil_rvalid,
    input        s_axil_rready,
    input [31:0] s_axil_rdata,
    input [ 1:0] s_axil_rresp,
    input        irq,
    input [ 2:0] irq_status,
    input [ 2:0] irq_enable,

    // descriptor and record port
    input                  d_rd_valid,
    input                  d_rd_ready,
    input [AXI_ADDR_W-1:0] d_rd_addr,
    input                  d_rdata_valid,
    input                  d_rd_done,
    input                  d_wr_valid,
    input                  d_wr_ready,
    input [AXI_ADDR_W-1:0] d_wr_addr,
    input [         255:0] d_wr_data,
    input                  d_wr_done,
    input                  dma_err_clear,

    // sm_seq
    input                  cmd_valid,
    input                  cmd_ready,
    input [           7:0] cmd_opcode,
    input [           2:0] cmd_set,
    input [AXI_ADDR_W-1:0] cmd_addr_a,
    input [AXI_ADDR_W-1:0] cmd_addr_b,
    input [AXI_ADDR_W-1:0] cmd_addr_key,
    input [AXI_ADDR_W-1:0] cmd_addr_out,
    input [          31:0] cmd_galois,
    input                  cpl_valid,
    input                  cpl_ready,

    // constant RAM
    input        crd_valid,
    input [12:0] crd_addr,
    input        ram_en,
    input        ram_we,
    input [12:0] ram_addr,

    // internal state
    input        locked,
    input        host_set_we,
    input        host_prime_we,
    input        prime_wr_valid,
    input [ 3:0] ring_state,
    input        active,
    input        halted,
    input        fatal,
    input [11:0] cmd_tail,
    input [11:0] cmd_head,
    input [11:0] cmd_mask,
    input [11:0] cpl_tail,
    input [11:0] cpl_head,
    input [11:0] cpl_mask
);

  // ring engine states, as in sm_cmd_ring
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_FETCH_WAIT = 4'd3;
  localparam [3:0] S_EXEC = 4'd5;
  localparam [3:0] S_WRITE_WAIT = 4'd8;
  localparam [3:0] S_FATAL = 4'd9;

  wire [4*AXI_ADDR_W+42:0] cmd_fields = {
    cmd_opcode, cmd_set, cmd_addr_a, cmd_addr_b, cmd_addr_key, cmd_addr_out, cmd_galois
  };

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
    !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
    !d_rd_valid && !d_wr_valid && !cmd_valid && !cpl_ready && !dma_err_clear);

  // register slave handshakes
  a_aw_w_together :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready);

  a_aw_needs_both :
  assert property (@(posedge clk) s_axil_awready |-> s_axil_awvalid && s_axil_wvalid);

  a_one_write :
  assert property (@(posedge clk) s_axil_awready |-> !s_axil_bvalid);

  a_one_read :
  assert property (@(posedge clk) s_axil_arready |-> !s_axil_rvalid);

  a_r_needs_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arready && !s_axil_arvalid |=> !s_axil_rvalid);

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Read against the last write of one word. Only words that keep all 32
  // bits and that nothing but the host changes are followed, so the read must
  // return the data of the last OKAY write whose response handshake came in
  // the cycle of its AR handshake or earlier.
  function automatic bit plain_word(input [13:0] word);
    plain_word = word == 14'h010 || word == 14'h018 || word == 14'h020 ||
                 (word[13:8] == 6'h01 && word[2:0] != 3'd7) || word[13];
  endfunction

  reg [13:0] open_word_reg;
  reg [31:0] open_data_reg;
  reg [13:0] last_word_reg;
  reg [31:0] last_data_reg;
  reg last_valid_reg;
  reg [31:0] expect_data_reg;
  reg expect_valid_reg;

  wire b_okay = s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b00;
  wire b_plain = b_okay && plain_word(open_word_reg);
  wire [13:0] ar_word = s_axil_araddr[15:2];

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      open_word_reg <= s_axil_awaddr[15:2];
      open_data_reg <= s_axil_wdata;
    end
    if (!rst_n) begin
      last_valid_reg   <= 1'b0;
      expect_valid_reg <= 1'b0;
    end else begin
      if (b_plain) begin
        last_word_reg  <= open_word_reg;
        last_data_reg  <= open_data_reg;
        last_valid_reg <= 1'b1;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        if (b_plain && open_word_reg == ar_word) begin
          expect_data_reg  <= open_data_reg;
          expect_valid_reg <= 1'b1;
        end else begin
          expect_data_reg  <= last_data_reg;
          expect_valid_reg <= last_valid_reg && last_word_reg == ar_word;
        end
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && s_axil_rready && s_axil_rresp == 2'b00 && expect_valid_reg |->
      s_axil_rdata == expect_data_reg);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // descriptor and record port
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_rd_valid && !d_rd_ready |=> d_rd_valid && $stable(
      d_rd_addr
  ));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_wr_valid && !d_wr_ready |=> d_wr_valid && $stable(
      d_wr_addr
  ) && $stable(
      d_wr_data
  ));

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {d_rd_valid, d_wr_valid, cmd_valid, cpl_ready, dma_err_clear}
  ));

  a_clear_then_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) dma_err_clear |=> d_rd_valid);

  a_fetch_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) d_rd_valid |-> !halted && !fatal);

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      d_wr_valid
  ) |-> (((cpl_tail + 12'd1) & cpl_mask) != (cpl_head & cpl_mask)));

  a_rdata_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_rdata_valid || d_rd_done |-> ring_state == S_FETCH_WAIT);

  a_wr_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) d_wr_done |-> ring_state == S_WRITE_WAIT);

  // sm_seq handshake
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_fields
  ));

  a_cpl_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> ring_state == S_EXEC);

  // ring state
  a_busy_active :
  assert property (@(posedge clk) disable iff (!rst_n) ring_state != S_IDLE |-> active);

  a_halt_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) !(halted && fatal));

  a_fatal_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |-> ring_state == S_FATAL);

  // every index within its ring's size
  a_cmd_index_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) ((cmd_tail | cmd_head) & ~cmd_mask) == '0);

  a_cpl_index_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) ((cpl_tail | cpl_head) & ~cpl_mask) == '0);

  // tables: the crd port is never delayed, and nothing is written while locked
  a_crd_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    crd_valid |=> ram_en && !ram_we && ram_addr == $past(
      crd_addr
  ));

  a_locked_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
    locked |-> !host_set_we && !host_prime_we && !ram_we);

  // The prime copies are written a cycle after the commit, and a host read
  // that meets that write takes the write data, which must hold one more cycle.
  a_prime_write_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) prime_wr_valid |-> !locked);

  a_prime_forward_held :
  assert property (@(posedge clk) disable iff (!rst_n) prime_wr_valid |-> !host_prime_we);

  // coverage of the main situations
  c_full_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    ring_state == 4'd6 && (((cpl_tail + 12'd1) & cpl_mask) == (cpl_head & cpl_mask)));

  c_fatal :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(fatal));

  c_halt :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(halted));


  // test plan cover points
  c_halt_queued :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(halted) && active);
  c_resume_queued :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(halted) && active && !fatal);
  c_table_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b10 && active && !halted);


  c_cmd_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_head == '0 && $past(cmd_head) != '0);
  c_cpl_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_tail == '0 && $past(cpl_tail) != '0);

endmodule

bind sm_cmd sm_cmd_chk #(
    .AXI_ADDR_W(AXI_ADDR_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .irq           (irq),
    .irq_status    (irq_status_reg),
    .irq_enable    (irq_enable_reg),
    .d_rd_valid    (d_rd_valid),
    .d_rd_ready    (d_rd_ready),
    .d_rd_addr     (d_rd_addr),
    .d_rdata_valid (d_rdata_valid),
    .d_rd_done     (d_rd_done),
    .d_wr_valid    (d_wr_valid),
    .d_wr_ready    (d_wr_ready),
    .d_wr_addr     (d_wr_addr),
    .d_wr_data     (d_wr_data),
    .d_wr_done     (d_wr_done),
    .dma_err_clear (dma_err_clear),
    .cmd_valid     (cmd_valid),
    .cmd_ready     (cmd_ready),
    .cmd_opcode    (cmd_opcode),
    .cmd_set       (cmd_set),
    .cmd_addr_a    (cmd_addr_a),
    .cmd_addr_b    (cmd_addr_b),
    .cmd_addr_key  (cmd_addr_key),
    .cmd_addr_out  (cmd_addr_out),
    .cmd_galois    (cmd_galois),
    .cpl_valid     (cpl_valid),
    .cpl_ready     (cpl_ready),
    .crd_valid     (crd_valid),
    .crd_addr      (crd_addr),
    .ram_en        (u_tables.ram_en),
    .ram_we        (u_tables.ram_we),
    .ram_addr      (u_tables.ram_addr),
    .locked        (locked),
    .host_set_we   (host_set_we),
    .host_prime_we (host_prime_we),
    .prime_wr_valid(u_tables.prime_wr_valid),
    .ring_state    (u_ring.state_reg),
    .active        (active),
    .halted        (halted),
    .fatal         (fatal),
    .cmd_tail      (cmd_tail_reg),
    .cmd_head      (u_ring.cmd_head_reg),
    .cmd_mask      (cmd_mask),
    .cpl_tail      (u_ring.cpl_tail_reg),
    .cpl_head      (cpl_head_reg),
    .cpl_mask      (cpl_mask)
);
