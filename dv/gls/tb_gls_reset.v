// Reset of the gate-level netlist of sm_top from an unknown state (Icarus)
`timescale 1ns / 1ps
module tb_gls_reset;

  localparam AXI_DATA_W = 256;
  localparam AXI_ADDR_W = 40;
  localparam AXI_ID_W = 5;
  localparam RESET_CYCLES = 16;
  localparam IDLE_CYCLES = 64;
  localparam CONTROLS = 11;

  reg clk;
  reg rst_n;
  integer cycle;
  integer errors;

  // inputs held idle: the far ends are reset with the block
  reg [15:0] s_axil_awaddr;
  reg s_axil_awvalid;
  reg [31:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  reg s_axil_wvalid;
  reg s_axil_bready;
  reg [15:0] s_axil_araddr;
  reg s_axil_arvalid;
  reg s_axil_rready;
  reg m_axi_awready;
  reg m_axi_wready;
  reg [AXI_ID_W-1:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  reg m_axi_bvalid;
  reg m_axi_arready;
  reg [AXI_ID_W-1:0] m_axi_rid;
  reg [AXI_DATA_W-1:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;

  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire [AXI_ID_W-1:0] m_axi_awid;
  wire [AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  wire [AXI_DATA_W-1:0] m_axi_wdata;
  wire [AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [AXI_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire irq;

  // An RTL top around unit netlists takes the layout build's parameters,
  // and the netlist of the whole top has them folded in.
`ifdef SM_GLS_RTL_TOP
  sm_top #(
      .BUTTERFLIES(4),
      .LOGN_MAX   (12),
      .L_MAX      (2)
  ) u_dut (
`else
  sm_top u_dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq)
  );

  // control outputs, valids and readys first
  wire [CONTROLS-1:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    m_axi_bready,
    m_axi_rready,
    s_axil_bvalid,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_arvalid,
    irq
  };

  function [8*16-1:0] control_name;
    input integer index;
    begin
      case (index)
        10: control_name = "s_axil_awready";
        9: control_name = "s_axil_wready";
        8: control_name = "s_axil_arready";
        7: control_name = "m_axi_bready";
        6: control_name = "m_axi_rready";
        5: control_name = "s_axil_bvalid";
        4: control_name = "s_axil_rvalid";
        3: control_name = "m_axi_awvalid";
        2: control_name = "m_axi_wvalid";
        1: control_name = "m_axi_arvalid";
        default: control_name = "irq";
      endcase
    end
  endfunction

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Checks are made at the falling edge. In reset every valid and ready must
  // be low once the first rising edge has loaded the reset values, and after
  // reset every control output must be 0 or 1.
  task check_controls;
    input in_reset;
    integer i;
    begin
      for (i = 0; i < CONTROLS; i = i + 1) begin
        if (controls[i] !== 1'b0 && controls[i] !== 1'b1) begin
          if (errors < 20) $display("GLS FAIL cycle %0d: %0s is %b", cycle, control_name(i), controls[i]);
          errors = errors + 1;
        end else if (in_reset && i > 0 && controls[i] !== 1'b0) begin
          if (errors < 20) $display("GLS FAIL cycle %0d: %0s high in reset", cycle, control_name(i));
          errors = errors + 1;
        end
      end
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    s_axil_awaddr = 16'd0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = 32'd0;
    s_axil_wstrb = 4'd0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_araddr = 16'd0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bid = {AXI_ID_W{1'b0}};
    m_axi_bresp = 2'd0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rid = {AXI_ID_W{1'b0}};
    m_axi_rdata = {AXI_DATA_W{1'b0}};
    m_axi_rresp = 2'd0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;

    // reset from an unknown state
    cycle = 0;
    @(posedge clk);
    for (cycle = 1; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls(1'b1);
      @(posedge clk);
    end
    #1 rst_n = 1'b1;

    // idle after reset
    for (cycle = RESET_CYCLES; cycle < RESET_CYCLES + IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls(1'b0);
    end

    if (errors == 0) $display("GLS PASS: %0d control outputs known through %0d idle cycles after reset",
                              CONTROLS, IDLE_CYCLES);
    else $display("GLS FAIL: %0d checks failed", errors);
    $finish;
  end

endmodule
