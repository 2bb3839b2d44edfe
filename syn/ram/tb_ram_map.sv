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

  logic            [WIDTH-1:0] model        [DEPTH];
  logic            [WIDTH-1:0] expect_data;
  logic                        expect_valid;
  longint unsigned             state;

  function automatic longint unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 64) begin
      longint unsigned bits = next_random();
      for (int j = 0; j < 64 && i + j < WIDTH; j++) word[i+j] = bits[j];
    end
    return word;
  endfunction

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

module tb_ram_map;

  localparam int K_256X256 = 0;
  localparam int K_256X128 = 2;
  localparam int K_2048X39 = 5;
  localparam int CASES = 7;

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
