// Assertions of sm_ram_fifo
module sm_ram_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH_LOG2 = 5
) (
    input                clk,
    input                rst_n,
    input                in_valid,
    input                in_ready,
    input [   WIDTH-1:0] in_data,
    input                out_valid,
    input                out_ready,
    input [   WIDTH-1:0] out_data,
    input [DEPTH_LOG2:0] count,
    input                ram_empty,
    input [         1:0] pending,
    input                head_valid,
    input                tail_valid
);

  localparam DEPTH = 1 << DEPTH_LOG2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // reference queue
  logic [WIDTH-1:0] queue    [$];
  logic             mismatch;

  always @(posedge clk) begin
    mismatch <= 1'b0;
    if (!rst_n) begin
      queue.delete();
    end else begin
      if (out_valid && out_ready) begin
        mismatch <= queue.size() == 0 || queue[0] !== out_data;
        if (queue.size() != 0) begin
          void'(queue.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        queue.push_back(in_data);
      end
    end
  end

  a_order :
  assert property (!mismatch);
  a_count :
  assert property (count == ($bits(count))'(queue.size()) && count <= DEPTH + 2);
  a_out_valid :
  assert property (out_valid == (queue.size() != 0));

  // output queue
  a_tail_behind_head :
  assert property (tail_valid |-> head_valid);
  a_room :
  assert property (pending != 2'd3);
  a_topped_up :
  assert property (!ram_empty |-> 32'(pending) + 32'(out_valid && out_ready) == 2);

  // sm_bconv_wr's credits keep this FIFO two entries short of full, so the
  // cover point is the RAM in use rather than a full FIFO
  c_ram_used :
  cover property (!ram_empty);
  c_two_arrive :
  cover property (out_valid && out_ready && !tail_valid && pending == 2'd1 && in_valid && ram_empty);

endmodule

bind sm_ram_fifo sm_ram_fifo_chk #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .count     (count),
    .ram_empty (ram_empty),
    .pending   (pending),
    .head_valid(head_valid_reg),
    .tail_valid(tail_valid_reg)
);
