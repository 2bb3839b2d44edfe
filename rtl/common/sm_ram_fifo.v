// Synchronous FIFO on a two-port RAM with valid/ready on both sides.
// Entries wait in sm_ram_1r1w and are fetched ahead into a two-entry output
// queue of flops, whose head is the FIFO output. While the RAM is empty, new
// entries go straight into the queue. The RAM is only written when the queue
// and the fetch in flight hold two entries, and each pop then fetches the
// next, so the outputs behave exactly as those of sm_fifo. It holds up to
// 2^DEPTH_LOG2 + 2 entries.
module sm_ram_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH_LOG2 = 5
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

  reg [DEPTH_LOG2:0] wr_ptr_reg;
  reg [DEPTH_LOG2:0] rd_ptr_reg;
  reg fetch_reg;
  reg head_valid_reg;
  reg tail_valid_reg;
  reg [WIDTH-1:0] head_reg;
  reg [WIDTH-1:0] tail_reg;

  wire [WIDTH-1:0] ram_rdata;

  // RAM occupancy
  wire ram_empty = (wr_ptr_reg == rd_ptr_reg);
  wire                ram_full = (wr_ptr_reg[DEPTH_LOG2] != rd_ptr_reg[DEPTH_LOG2]) &&
                                 (wr_ptr_reg[DEPTH_LOG2-1:0] == rd_ptr_reg[DEPTH_LOG2-1:0]);

  // queue entries kept after this cycle's pop, and those still to arrive
  wire pop = out_ready && head_valid_reg;
  wire [1:0] held = {1'b0, head_valid_reg} + {1'b0, tail_valid_reg} - {1'b0, pop};
  wire [1:0] pending = held + {1'b0, fetch_reg};

  // The RAM data in flight is older than a bypassed entry, so it arrives
  // first when both come in the same cycle.
  wire fetch = !ram_empty && (pending < 2'd2);
  wire bypass = in_valid && ram_empty && (pending < 2'd2);
  wire push = in_valid && !bypass && !ram_full;
  wire [1:0] filled = pending + {1'b0, bypass};
  wire [WIDTH-1:0] first_data = fetch_reg ? ram_rdata : in_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
      rd_ptr_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
      fetch_reg  <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      fetch_reg <= fetch;
    end
  end

  sm_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(DEPTH_LOG2)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(wr_ptr_reg[DEPTH_LOG2-1:0]),
      .wdata(in_data),
      .re   (fetch),
      .raddr(rd_ptr_reg[DEPTH_LOG2-1:0]),
      .rdata(ram_rdata)
  );

  // output queue
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= filled != 2'd0;
      tail_valid_reg <= filled[1];
    end
  end

  always @(posedge clk) begin
    if (held == 2'd0) begin
      head_reg <= first_data;
    end else if (pop) begin
      head_reg <= tail_reg;
    end

    if (held == 2'd0) begin
      tail_reg <= in_data;
    end else if (held == 2'd1) begin
      tail_reg <= first_data;
    end
  end

  assign in_ready = !ram_full;
  assign out_valid = head_valid_reg;
  assign out_data = head_reg;
  assign count     = (wr_ptr_reg - rd_ptr_reg) + {{DEPTH_LOG2{1'b0}}, fetch_reg} +
                     {{DEPTH_LOG2{1'b0}}, head_valid_reg} + {{DEPTH_LOG2{1'b0}}, tail_valid_reg};

endmodule
