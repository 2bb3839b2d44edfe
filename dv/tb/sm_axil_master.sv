// AXI4-Lite master BFM with blocking register access tasks
module sm_axil_master #(
    parameter int ADDR_W = 16,
    parameter int TIMEOUT_CYCLES = 100000
) (
    input logic clk,
    input logic rst_n,

    output logic [ADDR_W-1:0] m_axil_awaddr,
    output logic              m_axil_awvalid,
    input  logic              m_axil_awready,
    output logic [      31:0] m_axil_wdata,
    output logic [       3:0] m_axil_wstrb,
    output logic              m_axil_wvalid,
    input  logic              m_axil_wready,
    input  logic [       1:0] m_axil_bresp,
    input  logic              m_axil_bvalid,
    output logic              m_axil_bready,
    output logic [ADDR_W-1:0] m_axil_araddr,
    output logic              m_axil_arvalid,
    input  logic              m_axil_arready,
    input  logic [      31:0] m_axil_rdata,
    input  logic [       1:0] m_axil_rresp,
    input  logic              m_axil_rvalid,
    output logic              m_axil_rready
);

  // chance in percent that AW and W are presented a few cycles apart
  int unsigned              skew_pct;
  // largest random delay before BREADY or RREADY rises
  int unsigned              ready_delay_max;
  // random write strobes, which the block must ignore
  bit                       strobe_random;
  // while set, a write that has its response waiting keeps BREADY low
  bit                       hold_b;
  // a write_and_read call is running
  bit                       pair_busy;
  bit                       verbose;

  int unsigned              error_count;
  string                    first_error;
  // set when the last access was cut short by reset
  bit                       aborted;
  int unsigned              writes_done;
  int unsigned              reads_done;

  // access in progress, run by the clocked process below
  bit                       busy;
  bit                       op_write;
  time                      op_time;
  logic        [ADDR_W-1:0] op_addr;
  logic        [      31:0] op_data;
  logic        [       1:0] op_resp;
  int unsigned              aw_delay;
  int unsigned              w_delay;
  int unsigned              ready_delay;
  int unsigned              waited;
  bit                       addr_done;
  bit                       data_done;

  initial begin
    m_axil_awaddr = '0;
    m_axil_awvalid = 1'b0;
    m_axil_wdata = '0;
    m_axil_wstrb = '0;
    m_axil_wvalid = 1'b0;
    m_axil_bready = 1'b0;
    m_axil_araddr = '0;
    m_axil_arvalid = 1'b0;
    m_axil_rready = 1'b0;
    error_count = 0;
    first_error = "";
    busy = 1'b0;
    hold_b = 1'b0;
    pair_busy = 1'b0;
    if (!$value$plusargs("axil_skew_pct=%d", skew_pct)) skew_pct = 30;
    if (!$value$plusargs("axil_ready_delay=%d", ready_delay_max)) ready_delay_max = 2;
    strobe_random = $test$plusargs("axil_strobe_random") != 0;
    verbose = $test$plusargs("axil_verbose") != 0;
  end

  function automatic void report(string message);
    if (error_count == 0) first_error = message;
    error_count++;
    $display("[%0t] TB ERROR axil: %s", $time, message);
  endfunction

  function automatic void drop_all();
    m_axil_awvalid <= 1'b0;
    m_axil_wvalid  <= 1'b0;
    m_axil_bready  <= 1'b0;
    m_axil_arvalid <= 1'b0;
    m_axil_rready  <= 1'b0;
  endfunction

  // The first valid goes out in the cycle of the call, so a call in the
  // cycle that releases reset presents its transfer in the first cycle out
  // of reset.
  function automatic void start(bit write, logic [ADDR_W-1:0] addr, logic [31:0] data);
    busy = 1'b1;
    aborted = 1'b0;
    op_write = write;
    op_time = $time;
    op_addr = addr;
    op_data = data;
    op_resp = 2'bxx;
    aw_delay = 0;
    w_delay = 0;
    if (write && $urandom_range(99) < skew_pct) begin
      if ($urandom_range(1) == 1) aw_delay = $urandom_range(3, 1);
      else w_delay = $urandom_range(3, 1);
    end
    ready_delay = $urandom_range(ready_delay_max, 0);
    waited = 0;
    addr_done = 1'b0;
    data_done = 1'b0;
    if (write) begin
      m_axil_awaddr <= addr;
      m_axil_wdata  <= data;
      m_axil_wstrb  <= strobe_random ? 4'($urandom) : 4'hF;
      if (aw_delay == 0) m_axil_awvalid <= 1'b1;
      if (w_delay == 0) m_axil_wvalid <= 1'b1;
    end else begin
      m_axil_araddr  <= addr;
      m_axil_arvalid <= 1'b1;
    end
  endfunction

  // a ternary of two string literals is padded to the longer one
  function automatic string kind();
    if (op_write) return "write";
    return "read";
  endfunction

  function automatic void finish();
    busy = 1'b0;
    if (op_write) writes_done++;
    else reads_done++;
    if (verbose)
      $display(
          "[%0t] axil %s 0x%04h = 0x%08h resp %0d%s",
          $time,
          kind(),
          op_addr,
          op_data,
          op_resp,
          aborted ? ", cut by reset" : ""
      );
  endfunction

  // A call in the same time step as the edge is only picked up at the next
  // edge, because the valid it drives is not visible before.
  always @(posedge clk) begin
    if (busy && $time > op_time) begin
      waited++;
      if (!rst_n) begin
        drop_all();
        aborted = 1'b1;
        finish();
      end else if (op_write) begin
        if (m_axil_awvalid && m_axil_awready) begin
          m_axil_awvalid <= 1'b0;
          addr_done = 1'b1;
        end
        if (m_axil_wvalid && m_axil_wready) begin
          m_axil_wvalid <= 1'b0;
          data_done = 1'b1;
        end
        if (m_axil_bready && m_axil_bvalid) begin
          op_resp = m_axil_bresp;
          m_axil_bready <= 1'b0;
          finish();
        end else begin
          if (!addr_done && !m_axil_awvalid && waited >= aw_delay) m_axil_awvalid <= 1'b1;
          if (!data_done && !m_axil_wvalid && waited >= w_delay) m_axil_wvalid <= 1'b1;
          if (addr_done && data_done && !hold_b) begin
            if (ready_delay == 0) m_axil_bready <= 1'b1;
            else ready_delay--;
          end
        end
      end else begin
        if (m_axil_arvalid && m_axil_arready) begin
          m_axil_arvalid <= 1'b0;
          addr_done = 1'b1;
        end
        if (m_axil_rready && m_axil_rvalid) begin
          op_data = m_axil_rdata;
          op_resp = m_axil_rresp;
          m_axil_rready <= 1'b0;
          finish();
        end else if (addr_done) begin
          if (ready_delay == 0) m_axil_rready <= 1'b1;
          else ready_delay--;
        end
      end
      if (busy && waited > TIMEOUT_CYCLES) begin
        report($sformatf("%s 0x%04h got no response in %0d cycles", kind(), op_addr, TIMEOUT_CYCLES
               ));
        drop_all();
        finish();
      end
    end
  end

  // Call right after a rising edge.
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [1:0] expect_resp);
    while (busy || pair_busy) @(posedge clk);
    start(1'b1, addr, data);
    while (busy) @(posedge clk);
    if (!aborted && op_resp !== expect_resp)
      report($sformatf(
             "write 0x%04h = 0x%08h got resp %0d, expected %0d", addr, data, op_resp, expect_resp));
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    while (busy || pair_busy) @(posedge clk);
    start(1'b0, addr, 32'h0);
    while (busy) @(posedge clk);
    data = op_data;
    resp = op_resp;
  endtask

  // A write and a read presented in the same cycle, with both response
  // readys high from the start. Returns the cycles, counted from the first
  // valid, in which AW, W and AR were taken.
  task automatic write_and_read(input logic [ADDR_W-1:0] write_addr, input logic [31:0] write_data,
                                input logic [ADDR_W-1:0] read_addr, output logic [31:0] read_data,
                                output logic [1:0] write_resp, output logic [1:0] read_resp,
                                output int unsigned aw_cycle, output int unsigned w_cycle,
                                output int unsigned ar_cycle);
    bit aw_taken;
    bit w_taken;
    bit ar_taken;
    bit b_taken;
    bit r_taken;
    int unsigned count;
    while (busy || pair_busy) @(posedge clk);
    pair_busy = 1'b1;
    aborted   = 1'b0;
    m_axil_awaddr  <= write_addr;
    m_axil_wdata   <= write_data;
    m_axil_wstrb   <= 4'hF;
    m_axil_araddr  <= read_addr;
    m_axil_awvalid <= 1'b1;
    m_axil_wvalid  <= 1'b1;
    m_axil_arvalid <= 1'b1;
    m_axil_bready  <= 1'b1;
    m_axil_rready  <= 1'b1;
    aw_taken = 1'b0;
    w_taken = 1'b0;
    ar_taken = 1'b0;
    b_taken = 1'b0;
    r_taken = 1'b0;
    count = 0;
    while (!(b_taken && r_taken)) begin
      @(posedge clk);
      if (!rst_n) begin
        drop_all();
        aborted = 1'b1;
        break;
      end
      if (m_axil_awvalid && m_axil_awready) begin
        m_axil_awvalid <= 1'b0;
        aw_taken = 1'b1;
        aw_cycle = count;
      end
      if (m_axil_wvalid && m_axil_wready) begin
        m_axil_wvalid <= 1'b0;
        w_taken = 1'b1;
        w_cycle = count;
      end
      if (m_axil_arvalid && m_axil_arready) begin
        m_axil_arvalid <= 1'b0;
        ar_taken = 1'b1;
        ar_cycle = count;
      end
      if (m_axil_bvalid && m_axil_bready) begin
        if (!(aw_taken && w_taken)) report("write response before its address and data");
        write_resp = m_axil_bresp;
        m_axil_bready <= 1'b0;
        b_taken = 1'b1;
      end
      if (m_axil_rvalid && m_axil_rready) begin
        if (!ar_taken) report("read data before its address");
        read_data = m_axil_rdata;
        read_resp = m_axil_rresp;
        m_axil_rready <= 1'b0;
        r_taken = 1'b1;
      end
      count++;
      if (count > TIMEOUT_CYCLES) begin
        report($sformatf(
               "write 0x%04h with read 0x%04h got no response in %0d cycles",
               write_addr,
               read_addr,
               TIMEOUT_CYCLES
               ));
        drop_all();
        break;
      end
    end
    pair_busy = 1'b0;
  endtask

endmodule
