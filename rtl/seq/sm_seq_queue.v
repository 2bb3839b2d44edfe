// Pass queue of one unit: a FIFO in program order and a head register. The
// head is offered once its dependency test has passed, and the result is kept
// until the unit takes the pass, because the counters and ready bits it looks
// at only move towards completion while the pass waits.
module sm_seq_queue #(
    parameter WIDTH = 8,
    parameter DEPTH_LOG2 = 2
) (
    input clk,
    input rst_n,
    input flush,

    // append in program order
    input              in_valid,
    output             in_ready,
    input  [WIDTH-1:0] in_data,

    // entry about to become the head, and the table port grant
    output [WIDTH-1:0] next_data,
    input              load_en,
    output             head_load,

    // head and its dependency test
    output             head_valid,
    output [WIDTH-1:0] head_data,
    input              head_ok,

    // offer to the unit
    input  enable,
    output out_valid,
    input  out_ready,
    output empty
);

  wire                fifo_valid;
  wire [DEPTH_LOG2:0] fifo_count;

  reg                 head_valid_reg;
  reg  [   WIDTH-1:0] head_data_reg;
  reg                 ok_reg;

  wire                take = out_valid && out_ready;
  assign head_load = fifo_valid && load_en && !flush && (!head_valid_reg || take);

  sm_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(fifo_valid),
      .out_ready(head_load || flush),
      .out_data (next_data),
      .count    (fifo_count)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_valid_reg <= 1'b0;
      ok_reg         <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid_reg <= 1'b1;
        ok_reg         <= 1'b0;
      end else if (take) begin
        head_valid_reg <= 1'b0;
        ok_reg         <= 1'b0;
      end else if (head_valid_reg && head_ok) begin
        ok_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_data_reg <= next_data;
    end
  end

  assign head_valid = head_valid_reg;
  assign head_data  = head_data_reg;
  assign out_valid  = head_valid_reg && ok_reg && enable;
  assign empty      = !head_valid_reg && !fifo_valid;

  // fill level not needed, the head and empty flags say enough
  wire unused_count = |fifo_count;

endmodule
