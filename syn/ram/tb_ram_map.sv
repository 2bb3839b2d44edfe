// Random read/write traffic against the macro tiling of sm_ram_sp, compared
// with a plain array kept here.
module tb_ram_case #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter int ADDR_W = 8,
    parameter int EXP_KIND = 0,
    parameter int EXP_ROWS = 1,
    parameter int EXP_COLS = 1,
    parameter longint SEED = 1,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output int   checks,
    output int   errors,
    output logic done
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  sm_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model        [DEPTH];
  logic [WIDTH-1:0] expect_data;
  logic             expect_valid;

  `include "tb_ram_random.svh"

  initial begin
    state = SEED * 64'h9E3779B97F4A7C15 + 1;
    checks = 0;
    errors = 0;
    done = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expect_valid = 1'b0;

    // tiling as planned for this size
    if (u_dut.KIND != EXP_KIND || u_dut.ROWS != EXP_ROWS || u_dut.COLS != EXP_COLS) begin
      $display("ERROR %0dx%0d: kind %0d rows %0d cols %0d, expected %0d %0d %0d", DEPTH, WIDTH,
               u_dut.KIND, u_dut.ROWS, u_dut.COLS, EXP_KIND, EXP_ROWS, EXP_COLS);
      errors++;
    end

    // fill every word so that reads never see an unwritten row
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(a);
      wdata = random_word();
      model[a] = wdata;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expect_valid) begin
        checks++;
        if (rdata !== expect_data) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR %0dx%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle, rdata,
                     expect_data);
          end
        end
      end

      en = (next_random() % 10) < 7;
      we = (next_random() % 10) < 4;
      addr = ADDR_W'(next_random() % DEPTH);
      wdata = random_word();
      if (en && we) begin
        model[addr]  = wdata;
        expect_valid = 1'b0;
      end else if (en) begin
        expect_data  = model[addr];
        expect_valid = 1'b1;
      end
    end

    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule

// The same against the register file tiling of sm_ram_1r1w. Reads of the word
// written in the same cycle are left out, because they are undefined.
module tb_regfile_case #(
    parameter int WIDTH = 46,
    parameter int DEPTH = 32,
    parameter int ADDR_W = 5,
    parameter int EXP_KIND = 0,
    parameter int EXP_ROWS = 1,
    parameter int EXP_COLS = 1,
    parameter longint SEED = 1,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output int   checks,
    output int   errors,
    output logic done
);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  sm_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model        [DEPTH];
  logic [WIDTH-1:0] expect_data;
  logic             expect_valid;

  `include "tb_ram_random.svh"

  initial begin
    state = SEED * 64'h9E3779B97F4A7C15 + 1;
    checks = 0;
    errors = 0;
    done = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    expect_valid = 1'b0;

    // tiling as planned for this size
    if (u_dut.KIND != EXP_KIND || u_dut.ROWS != EXP_ROWS || u_dut.COLS != EXP_COLS) begin
      $display("ERROR 1r1w %0dx%0d: kind %0d rows %0d cols %0d, expected %0d %0d %0d", DEPTH,
               WIDTH, u_dut.KIND, u_dut.ROWS, u_dut.COLS, EXP_KIND, EXP_ROWS, EXP_COLS);
      errors++;
    end

    // fill every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = ADDR_W'(a);
      wdata = random_word();
      model[a] = wdata;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expect_valid) begin
        checks++;
        if (rdata !== expect_data) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR 1r1w %0dx%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle,
                     rdata, expect_data);
          end
        end
      end

      we = (next_random() % 10) < 5;
      waddr = ADDR_W'(next_random() % DEPTH);
      wdata = random_word();
      re = (next_random() % 10) < 6;
      raddr = ADDR_W'(next_random() % DEPTH);
      if (re && we && raddr == waddr) re = 1'b0;
      expect_valid = re;
      if (re) expect_data = model[raddr];
      if (we) model[waddr] = wdata;
    end

    @(negedge clk);
    we   = 1'b0;
    re   = 1'b0;
    done = 1'b1;
  end

endmodule

// Random traffic through sm_ram_fifo on the macros, against a queue kept here.
// A second pair gets the same traffic, cut to what sm_fifo of the same depth
// accepts, and its outputs must equal those of sm_fifo in every cycle.
module tb_fifo_case #(
    parameter int WIDTH = 527,
    parameter int DEPTH_LOG2 = 5,
    parameter longint SEED = 1,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output int   checks,
    output int   errors,
    output logic done
);

  logic                rst_n;
  logic                in_valid;
  logic                in_ready;
  logic [   WIDTH-1:0] in_data;
  logic                out_valid;
  logic                out_ready;
  logic [   WIDTH-1:0] out_data;
  logic [DEPTH_LOG2:0] count;

  sm_ram_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  logic             pair_valid;
  logic             pair_ready;
  logic             pair_out_valid;
  logic [WIDTH-1:0] pair_out_data;
  logic             ref_ready;
  logic             ref_out_valid;
  logic [WIDTH-1:0] ref_out_data;

  sm_ram_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_pair (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pair_valid),
      .in_ready (pair_ready),
      .in_data  (in_data),
      .out_valid(pair_out_valid),
      .out_ready(out_ready),
      .out_data (pair_out_data),
      .count    ()
  );

  sm_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_ref (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pair_valid),
      .in_ready (ref_ready),
      .in_data  (in_data),
      .out_valid(ref_out_valid),
      .out_ready(out_ready),
      .out_data (ref_out_data),
      .count    ()
  );

  assign pair_valid = in_valid && ref_ready;

  logic [WIDTH-1:0] queue    [$];
  int               in_rate;
  int               out_rate;

  `include "tb_ram_random.svh"

  initial begin
    state = SEED * 64'h9E3779B97F4A7C15 + 1;
    checks = 0;
    errors = 0;
    done = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // rates change every 500 cycles, so the FIFO runs empty, full and between
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        in_rate  = int'(next_random() % 11);
        out_rate = int'(next_random() % 11);
      end
      in_valid  = int'(next_random() % 10) < in_rate;
      in_data   = random_word();
      out_ready = int'(next_random() % 10) < out_rate;
      #1;

      if (out_valid != (queue.size() != 0) || 32'(count) != queue.size()) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR fifo cycle %0d: out_valid %0d count %0d, %0d entries held", cycle,
                   out_valid, count, queue.size());
        end
      end
      if (in_valid && !in_ready && queue.size() < (1 << DEPTH_LOG2)) begin
        errors++;
        $display("ERROR fifo cycle %0d: refused with %0d entries", cycle, queue.size());
      end
      if (pair_out_valid !== ref_out_valid || (ref_out_valid && pair_out_data !== ref_out_data) ||
          (pair_valid && !pair_ready)) begin
        errors++;
        if (errors < 10) $display("ERROR fifo cycle %0d: differs from sm_fifo", cycle);
      end
      if (out_valid && out_ready) begin
        checks++;
        if (queue.size() == 0 || out_data !== queue[0]) begin
          errors++;
          if (errors < 10) $display("ERROR fifo cycle %0d: wrong head", cycle);
        end
        if (queue.size() != 0) void'(queue.pop_front());
      end
      if (in_valid && in_ready) queue.push_back(in_data);
      @(negedge clk);
    end

    in_valid  = 1'b0;
    out_ready = 1'b0;
    done      = 1'b1;
  end

endmodule

module tb_ram_map;

  localparam int K_256X256 = 0;
  localparam int K_256X128 = 2;
  localparam int K_2048X39 = 5;
  localparam int K_RF_32X46 = 0;
  localparam int K_RF_64X64 = 1;
  localparam int K_RF_128X64 = 2;
  localparam int CASES = 14;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int   checks[CASES];
  int   errors[CASES];
  logic done  [CASES];

  // scratchpad banks at LOGN_MAX 14, 13 and 12
  tb_ram_case #(256, 1024, 10, K_256X256, 4, 1, 11) u_bank14 (
      clk,
      checks[0],
      errors[0],
      done[0]
  );
  tb_ram_case #(256, 512, 9, K_256X256, 2, 1, 12) u_bank13 (
      clk,
      checks[1],
      errors[1],
      done[1]
  );
  tb_ram_case #(256, 256, 8, K_256X256, 1, 1, 13) u_bank12 (
      clk,
      checks[2],
      errors[2],
      done[2]
  );

  // constant RAM and the 128-bit DMA half-word store
  tb_ram_case #(32, 8192, 13, K_2048X39, 4, 1, 14) u_const (
      clk,
      checks[3],
      errors[3],
      done[3]
  );
  tb_ram_case #(128, 32, 5, K_256X128, 1, 1, 15) u_half (
      clk,
      checks[4],
      errors[4],
      done[4]
  );

  // odd sizes: width tiling with a short address, and both directions
  tb_ram_case #(300, 100, 7, K_256X256, 1, 2, 16) u_wide (
      clk,
      checks[5],
      errors[5],
      done[5]
  );
  tb_ram_case #(64, 3000, 12, K_2048X39, 2, 2, 17) u_odd (
      clk,
      checks[6],
      errors[6],
      done[6]
  );

  // register files: the sm_bconv_wr output FIFO at the default and layout
  // builds, then one size for each other kind and depth tiling
  tb_regfile_case #(527, 32, 5, K_RF_32X46, 1, 12, 18) u_rf_fifo (
      clk,
      checks[7],
      errors[7],
      done[7]
  );
  tb_regfile_case #(128, 64, 6, K_RF_64X64, 1, 2, 19) u_rf_64 (
      clk,
      checks[8],
      errors[8],
      done[8]
  );
  tb_regfile_case #(64, 200, 8, K_RF_128X64, 2, 1, 20) u_rf_deep (
      clk,
      checks[9],
      errors[9],
      done[9]
  );

  // prime table: a field copy and the host copy
  tb_regfile_case #(32, 32, 5, K_RF_32X46, 1, 1, 23) u_rf_field (
      clk,
      checks[12],
      errors[12],
      done[12]
  );
  tb_regfile_case #(32, 256, 8, K_RF_128X64, 2, 1, 24) u_rf_host (
      clk,
      checks[13],
      errors[13],
      done[13]
  );

  // the FIFO on its macros
  tb_fifo_case #(527, 5, 21) u_fifo (
      clk,
      checks[10],
      errors[10],
      done[10]
  );
  tb_fifo_case #(525, 2, 22) u_fifo_short (
      clk,
      checks[11],
      errors[11],
      done[11]
  );

  initial begin
    int passed;
    int failed;
    passed = 0;
    failed = 0;
    wait (done.and());
    for (int i = 0; i < CASES; i++) begin
      if (errors[i] == 0 && checks[i] > 1000) begin
        passed++;
      end else begin
        failed++;
        $display("case %0d failed: %0d errors in %0d checks", i, errors[i], checks[i]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "RAM mapping check failed");
    $finish;
  end

endmodule
