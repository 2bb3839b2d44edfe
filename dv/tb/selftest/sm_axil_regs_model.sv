// Register file behind an AXI4-Lite slave port, with random ready delays
module sm_axil_regs_model #(
    parameter int STALL_PCT = 30,
    parameter logic [15:0] ERROR_BASE = 16'hF000
) (
    input logic clk,
    input logic rst_n,

    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready
);

  bit          [31:0] regs       [int unsigned];

  bit                 have_addr;
  bit                 read_busy;
  bit                 have_data;
  logic        [15:0] write_addr;
  logic        [31:0] write_data;
  int unsigned        writes;
  int unsigned        reads;

  initial begin
    s_axil_awready = 1'b0;
    s_axil_wready  = 1'b0;
    s_axil_bresp   = 2'd0;
    s_axil_bvalid  = 1'b0;
    s_axil_arready = 1'b0;
    s_axil_rdata   = 32'h0;
    s_axil_rresp   = 2'd0;
    s_axil_rvalid  = 1'b0;
  end

  function automatic bit ready_now();
    return $urandom_range(99) >= STALL_PCT;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      have_addr = 1'b0;
      have_data = 1'b0;
      read_busy = 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_bvalid  <= 1'b0;
      s_axil_arready <= 1'b0;
      s_axil_rvalid  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        have_addr  = 1'b1;
        write_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        have_data  = 1'b1;
        write_data = s_axil_wdata;
      end
      if (s_axil_bvalid && s_axil_bready) s_axil_bvalid <= 1'b0;
      if (have_addr && have_data && !s_axil_bvalid) begin
        s_axil_bresp <= write_addr >= ERROR_BASE ? 2'd2 : 2'd0;
        if (write_addr < ERROR_BASE) regs[write_addr] = write_data;
        s_axil_bvalid <= 1'b1;
        have_addr = 1'b0;
        have_data = 1'b0;
        writes++;
      end
      s_axil_awready <= !have_addr && ready_now();
      s_axil_wready  <= !have_data && ready_now();

      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
        read_busy = 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_rdata  <= regs.exists(s_axil_araddr) ? regs[s_axil_araddr] : 32'h0;
        s_axil_rresp  <= s_axil_araddr >= ERROR_BASE ? 2'd2 : 2'd0;
        s_axil_rvalid <= 1'b1;
        read_busy = 1'b1;
        reads++;
      end
      s_axil_arready <= !read_busy && ready_now();
    end
  end

endmodule
