// Assertions of sm_auto_galois, bound into every instance.
module sm_auto_galois_chk #(
    parameter LOGN_MAX = 14
) (
    input              clk,
    input              rst_n,
    input              start,
    input [       7:0] opcode,
    input [      31:0] arg,
    input [       4:0] logn,
    input              done,
    input [LOGN_MAX:0] g,
    input [LOGN_MAX:0] h
);

  localparam [7:0] OP_ROTATE = 8'd3;
  localparam [7:0] OP_CONJ = 8'd4;
  localparam [7:0] OP_GALOIS = 8'd5;

  // power steps, Newton phases and the done register, with room to spare
  localparam LATENCY = LOGN_MAX + 8;

  logic busy;
  int   age;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
    end else if (done) begin
      busy <= 1'b0;
    end
    if (!rst_n || start) begin
      age <= 0;
    end else if (busy) begin
      age <= age + 1;
    end
  end

  function automatic longint unsigned expected_g(input logic [7:0] op, input logic [31:0] word,
                                                 input logic [4:0] size);
    longint unsigned n;
    longint unsigned e;
    longint unsigned r;
    logic [31:0] magnitude;
    n = 64'd1 << size;
    magnitude = -word;
    if (op == OP_CONJ) return 2 * n - 1;
    if (op == OP_GALOIS) return 64'(word);
    e = word[31] ? n / 2 - 64'(magnitude) : 64'(word);
    // The simulator may evaluate this in cycles without done, where the fields are
    // free, so the power is taken by squaring over the reduced exponent.
    e = e % (n / 2);
    r = 1;
    for (longint unsigned base = 5; e != 0; e = e >> 1) begin
      if (e[0]) r = r * base % (2 * n);
      base = base * base % (2 * n);
    end
    return r;
  endfunction

  wire [LOGN_MAX+1:0] two_n = (LOGN_MAX + 2)'(1) << (logn + 5'd1);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_start_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> logn >= 5'd3 && logn <= 5'(LOGN_MAX) &&
              (opcode == OP_ROTATE || opcode == OP_CONJ || opcode == OP_GALOIS));

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable(
      opcode
  ) && $stable(
      arg
  ) && $stable(
      logn
  ));

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> age < LATENCY);

  a_g :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> 64'(g) == expected_g(
      opcode, arg, logn
  ));

  a_h_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> h[0] && (64'(h) < 64'(two_n)) && (64'(g) * 64'(h)) % 64'(two_n) == 64'd1);

endmodule

bind sm_auto_galois sm_auto_galois_chk #(
    .LOGN_MAX(LOGN_MAX)
) u_sm_auto_galois_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .start (start),
    .opcode(opcode),
    .arg   (arg),
    .logn  (logn),
    .done  (done),
    .g     (g),
    .h     (h)
);
