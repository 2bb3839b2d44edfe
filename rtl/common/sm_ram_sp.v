// Single-port RAM wrapper. Read data appears the cycle after the access.
// The behavioural array stands in for the platform macro in simulation;
// contents are undefined after reset.
module sm_ram_sp #(
  parameter WIDTH = 256,
  parameter DEPTH = 1024,
  parameter ADDR_W = 10
) (
  input                   clk,
  input                   en,
  input                   we,
  input      [ADDR_W-1:0] addr,
  input      [WIDTH-1:0]  wdata,
  output reg [WIDTH-1:0]  rdata
);

  reg [WIDTH-1:0] mem_reg [0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata <= mem_reg[addr];
      end
    end
  end

endmodule
