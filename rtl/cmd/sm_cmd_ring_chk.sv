// Command ring of sm_cmd against the host ring model, for simulation, bound
// into every instance next to sm_cmd_chk. Every ring entry is fetched once
// from its ring address, handed to sm_seq once as fetched, and gets one record
// at the completion tail, across halt, resume and the rewrite after a failed
// record, within a bounded number of the engine's own cycles.
module sm_cmd_ring_chk #(
    parameter AXI_ADDR_W = 40
) (
    input clk,
    input rst_n,

    input [15:2] s_axil_awaddr,
    input        s_axil_awvalid,
    input        s_axil_awready,
    input [31:0] s_axil_wdata,
    input        s_axil_bvalid,
    input        s_axil_bready,
    input [ 1:0] s_axil_bresp,
    input [15:2] s_axil_araddr,
    input        s_axil_arvalid,
    input        s_axil_arready,
    input        s_axil_rvalid,
    input        s_axil_rready,
    input [31:0] s_axil_rdata,

    input                  d_rd_valid,
    input                  d_rd_ready,
    input [AXI_ADDR_W-1:0] d_rd_addr,
    input                  d_rdata_valid,
    input [         255:0] d_rdata,
    input                  d_rd_done,
    input                  d_rd_err,
    input                  d_wr_valid,
    input                  d_wr_ready,
    input [AXI_ADDR_W-1:0] d_wr_addr,
    input [         255:0] d_wr_data,
    input                  d_wr_done,
    input                  d_wr_err,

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
    input [           1:0] cpl_status,

    input [11:0] cmd_head,
    input [11:0] cpl_tail
);

  sm_cmd_ring_model_chk #(.AXI_ADDR_W(AXI_ADDR_W)) u_model (.*);

  // The GALOIS word is checked here and not in the model, whose ports the ring
  // proof connects by name.
  reg [31:0] galois_reg;

  always @(posedge clk) begin
    if (d_rdata_valid && u_model.e_fetch_open_reg && u_model.e_words_reg == 2'd1) begin
      galois_reg <= d_rdata[64+:32];
    end
  end

  // register writes of the ring are never refused
  a_ring_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && s_axil_bready && u_model.ring_write |-> s_axil_bresp == 2'b00);

  // the entry at the head is fetched once, from its ring address
  a_fetch_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) d_rd_valid |-> u_model.fetch_enabled);
  a_fetch_pending :
  assert property (@(posedge clk) disable iff (!rst_n) d_rd_valid |-> u_model.fetch_pending);
  a_fetch_once :
  assert property (@(posedge clk) disable iff (!rst_n) d_rd_valid |-> u_model.fetch_first);
  a_fetch_addr :
  assert property (@(posedge clk) disable iff (!rst_n) d_rd_valid |-> u_model.fetch_at_head);

  // handed to sm_seq once, as fetched
  a_hand_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> u_model.hand_first);
  a_hand_fields :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> u_model.hand_as_fetched);
  a_hand_galois :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> cmd_galois == galois_reg);
  a_status_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_ready |-> u_model.status_first);

  // one record per entry, at the completion tail, after its command
  a_record_after_command :
  assert property (@(posedge clk) disable iff (!rst_n) d_wr_valid |-> u_model.record_after_command);
  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) d_wr_valid |-> u_model.record_room);
  a_record_addr :
  assert property (@(posedge clk) disable iff (!rst_n) d_wr_valid |-> u_model.record_at_tail);
  a_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n) d_wr_valid |-> u_model.record_as_expected);
  a_record_rewrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_wr_valid && u_model.e_rewrite_reg |-> u_model.record_as_before);

  // what the host reads back
  a_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && s_axil_rready && u_model.r_checked_reg |-> u_model.read_as_expected);

  // progress, counted in the engine's own cycles
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) u_model.progress_in_bound);
  a_record_after_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && cpl_ready && u_model.record_room |-> ##2 d_wr_valid);
  a_index_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_model.rec_ok |=> cmd_head == u_model.head_index && cpl_tail == u_model.tail_index);

endmodule

bind sm_cmd sm_cmd_ring_chk #(
    .AXI_ADDR_W(AXI_ADDR_W)
) u_ring_chk (
    .s_axil_awaddr(s_axil_awaddr[15:2]),
    .s_axil_araddr(s_axil_araddr[15:2]),
    .*
);
