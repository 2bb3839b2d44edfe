// Pass order and progress of sm_ntt at its scratchpad port, bound into every
// instance next to sm_ntt_chk.
module sm_ntt_pass_chk #(
    parameter BUTTERFLIES = 16
) (
    input                     clk,
    input                     rst_n,
    input                     pass_valid,
    input                     pass_ready,
    input [              3:0] pass_slot,
    input [              4:0] pass_logn,
    input                     pass_done,
    input                     abort,
    input                     spad_own,
    input [              3:0] spad_slot,
    input [BUTTERFLIES/4-1:0] spad_rd_en,
    input [BUTTERFLIES/4-1:0] spad_wr_en
);

  localparam LANES = BUTTERFLIES / 4;
  localparam DEPTH = 4;
  localparam AGE_W = 16;

  // A stage reads 2^(logn-3)/LANES words, at half rate when fused, and
  // needs a few dozen cycles of warm-up and drain.
  function automatic [AGE_W-1:0] f_bound(input [4:0] logn);
    f_bound = AGE_W'(logn) * ((AGE_W'(1) << (logn - 5'd2)) / AGE_W'(LANES) + AGE_W'(64));
  endfunction

  // accepted passes, oldest first
  logic [3:0] queue_slot[DEPTH];
  logic [AGE_W-1:0] queue_bound[DEPTH];
  logic [2:0] queue_count;
  logic [AGE_W-1:0] age;

  wire accept = pass_valid && pass_ready;
  wire [1:0] fill = 2'(queue_count - 3'(pass_done));
  wire owner_valid = pass_done ? queue_count > 3'd1 : queue_count != 3'd0;
  wire [3:0] owner_slot = pass_done ? queue_slot[1] : queue_slot[0];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      queue_count <= '0;
      age <= '0;
    end else begin
      queue_count <= queue_count + 3'(accept) - 3'(pass_done);
      if (pass_done || queue_count == 3'd0) age <= '0;
      else if (age != '1) age <= age + 1'b1;
    end
    if (pass_done) begin
      for (int e = 0; e < DEPTH - 1; e++) begin
        queue_slot[e]  <= queue_slot[e+1];
        queue_bound[e] <= queue_bound[e+1];
      end
    end
    if (accept) begin
      queue_slot[fill]  <= pass_slot;
      queue_bound[fill] <= f_bound(pass_logn);
    end
  end

  wire access = (|spad_rd_en) || (|spad_wr_en);

  a_access_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    access |-> spad_own && owner_valid && spad_slot == owner_slot);

  a_done_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done && !abort |-> queue_count != 3'd0);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_count != 3'd0 |-> age < queue_bound[0]);

endmodule

bind sm_ntt sm_ntt_pass_chk #(
    .BUTTERFLIES(BUTTERFLIES)
) u_pass_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass_slot (pass_slot),
    .pass_logn (pass_logn),
    .pass_done (pass_done),
    .abort     (abort),
    .spad_own  (spad_own),
    .spad_slot (spad_slot),
    .spad_rd_en(spad_rd_en),
    .spad_wr_en(spad_wr_en)
);
