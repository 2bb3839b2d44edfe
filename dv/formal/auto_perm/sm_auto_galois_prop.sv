// g and h of sm_auto_galois against their definitions, for every valid command.
module sm_auto_galois_prop #(
    parameter LOGN_MAX = 5,
    // smallest log2 N the environment offers
    parameter LOGN_LOW = 3
) (
    input        clk,
    input        start,
    input  [7:0] opcode,
    input  [31:0] arg,
    input  [4:0] logn
);

  localparam INDEX_W = LOGN_MAX + 1;
  localparam [7:0] OP_ROTATE = 8'd3;
  localparam [7:0] OP_CONJ = 8'd4;
  localparam [7:0] OP_GALOIS = 8'd5;
  // power steps, Newton phases and the done register
  localparam LATENCY = LOGN_MAX + 8;

  reg init_reg = 1'b0;
  reg rst_n_reg = 1'b0;

  always @(posedge clk) begin
    init_reg  <= 1'b1;
    rst_n_reg <= init_reg;
  end

  wire               done;
  wire [INDEX_W-1:0] g;
  wire [INDEX_W-1:0] h;

  sm_auto_galois #(
      .LOGN_MAX(LOGN_MAX)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n_reg),
      .start (start),
      .opcode(opcode),
      .arg   (arg),
      .logn  (logn),
      .done  (done),
      .g     (g),
      .h     (h)
  );

  reg        busy;
  reg [4:0]  age;
  reg [7:0]  opcode_q;
  reg [31:0] arg_q;
  reg [4:0]  logn_q;

  always @(posedge clk) begin
    opcode_q <= opcode;
    arg_q    <= arg;
    logn_q   <= logn;
    if (!rst_n_reg) begin
      busy <= 1'b0;
      age  <= 5'd0;
    end else if (start) begin
      busy <= 1'b1;
      age  <= 5'd0;
    end else if (done) begin
      busy <= 1'b0;
    end else if (busy) begin
      age <= age + 5'd1;
    end
  end

  // the step as an exponent, N/2 + s for a negative s
  wire [31:0] magnitude = -arg;
  wire [INDEX_W-1:0] half = {{(INDEX_W - 1) {1'b0}}, 1'b1} << (logn - 5'd1);
  wire [INDEX_W-1:0] exponent = arg[31] ? half - magnitude[INDEX_W-1:0] : arg[INDEX_W-1:0];
  wire [INDEX_W-1:0] mask = ~({INDEX_W{1'b1}} << (logn + 5'd1));

  // 5^e mod 2N by repeated multiplication, independent of the unit's method
  function automatic [INDEX_W-1:0] power_of_five;
    input [INDEX_W-1:0] e;
    input [INDEX_W-1:0] m;
    integer i;
    reg [INDEX_W-1:0] r;
    begin
      r = {{(INDEX_W - 1) {1'b0}}, 1'b1};
      for (i = 0; i < (1 << (LOGN_MAX - 1)); i = i + 1) begin
        if (i < e) begin
          r = (r + (r << 2)) & m;
        end
      end
      power_of_five = r;
    end
  endfunction

  wire [INDEX_W-1:0] expected_g = (opcode == OP_CONJ) ? mask :
      (opcode == OP_GALOIS) ? arg[INDEX_W-1:0] : power_of_five(exponent, mask);

  // environment: valid commands, one at a time, held until done
  always @(*) begin
    if (rst_n_reg) begin
      if (start) begin
        assume (!busy);
      end
      if (busy) begin
        assume (opcode == opcode_q && arg == arg_q && logn == logn_q);
      end
      if (start || busy) begin
        assume (opcode == OP_ROTATE || opcode == OP_CONJ || opcode == OP_GALOIS);
        assume (logn >= LOGN_LOW[4:0] && logn <= LOGN_MAX[4:0]);
        if (opcode == OP_ROTATE) begin
          assume (arg[31] ? magnitude < {{(32 - INDEX_W) {1'b0}}, half} :
                  arg < {{(32 - INDEX_W) {1'b0}}, half});
        end
        if (opcode == OP_GALOIS) begin
          assume (arg[0] && (arg & ~{{(32 - INDEX_W) {1'b0}}, mask}) == 32'd0);
        end
      end
    end
  end

  // properties
  always @(*) begin
    if (rst_n_reg) begin
      if (done) begin
        assert (busy);
        assert (g == expected_g);
        assert (((g * h) & mask) == {{(INDEX_W - 1) {1'b0}}, 1'b1} && (h & ~mask) == '0);
      end
      if (busy) begin
        assert (age < LATENCY);
      end
    end
  end

endmodule
