// Synchronous FIFO in flops with valid/ready on both sides.
module sm_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH_LOG2 = 2
) (
    input                 clk,
    input                 rst_n,
    input                 in_valid,
    output                in_ready,
    input  [   WIDTH-1:0] in_data,
    output                out_valid,
    input                 out_ready,
    output [   WIDTH-1:0] out_data,
    output [DEPTH_LOG2:0] count
);

  localparam DEPTH = 1 << DEPTH_LOG2;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [DEPTH_LOG2:0] wr_ptr_reg;
  reg [DEPTH_LOG2:0] rd_ptr_reg;

  wire full  = (wr_ptr_reg[DEPTH_LOG2] != rd_ptr_reg[DEPTH_LOG2]) &&
               (wr_ptr_reg[DEPTH_LOG2-1:0] == rd_ptr_reg[DEPTH_LOG2-1:0]);
  wire empty = (wr_ptr_reg == rd_ptr_reg);
  wire push = in_valid && !full;
  wire pop = out_ready && !empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
      rd_ptr_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg[DEPTH_LOG2-1:0]] <= in_data;
    end
  end

  assign in_ready  = !full;
  assign out_valid = !empty;
  assign out_data  = mem_reg[rd_ptr_reg[DEPTH_LOG2-1:0]];
  assign count     = wr_ptr_reg - rd_ptr_reg;

endmodule
