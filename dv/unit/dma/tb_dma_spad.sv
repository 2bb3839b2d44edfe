// Scratchpad ports 0 and 1 as seen by sm_dma: random grants, reads return
// three cycles after acceptance.
module tb_dma_spad #(
    parameter WIDX_W = 11,
    parameter RD_LAT = 3
) (
    input               clk,
    input               rst_n,
    input               in_valid,
    output              in_ready,
    input  [       3:0] in_slot,
    input  [WIDX_W-1:0] in_word,
    input  [     255:0] in_wdata,
    input               out_valid,
    output              out_ready,
    input  [       3:0] out_slot,
    input  [WIDX_W-1:0] out_word,
    output              out_rd_valid,
    output [     255:0] out_rd_data
);

  localparam WORDS = 1 << WIDX_W;

  // knobs, set by the test
  int in_ready_pct = 70;
  int out_ready_pct = 70;
  int stall_pct = 1;
  int stall_max = 60;

  int errors = 0;
  int in_words = 0;
  int out_words = 0;

  logic [255:0] slot_mem[16][WORDS];

  // grants are drawn a cycle ahead and do not look at the request
  bit in_grant = 0;
  bit out_grant = 0;
  int in_stall = 0;
  int out_stall = 0;

  assign in_ready  = in_grant;
  assign out_ready = out_grant;

  longint unsigned rng = 64'h2545F4914F6CDD1D;

  function automatic int unsigned rnd(int unsigned n);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return (n == 0) ? 0 : int'(rng % n);
  endfunction

  function automatic void seed(longint unsigned s);
    rng = s ^ 64'h5851F42D4C957F2D;
    if (rng == 0) rng = 1;
  endfunction

  // source content of the write transfers
  function automatic logic [255:0] pattern(int slot, int word);
    logic [255:0] v;
    longint unsigned x;
    for (int i = 0; i < 8; i++) begin
      x = longint'(slot) * 64'h1000_0000 + longint'(word) * 16 + i + 64'h7777;
      x = x * 64'h9E3779B97F4A7C15;
      x = x ^ (x >> 31);
      v[i*32+:32] = x[31:0];
    end
    return v;
  endfunction

  function automatic void fill(int slot);
    for (int w = 0; w < WORDS; w++) slot_mem[slot][w] = pattern(slot, w);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("%0t spad: %s", $time, msg);
  endfunction

  logic [RD_LAT-1:0] line_valid = '0;
  logic [     255:0] line_data       [RD_LAT];

  bit                in_hold = 0;
  bit                out_hold = 0;
  logic [WIDX_W+3:0] in_last;
  logic [     255:0] in_last_data;
  logic [WIDX_W+3:0] out_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
      in_grant   <= 1'b0;
      out_grant  <= 1'b0;
      in_hold    <= 0;
      out_hold   <= 0;
      in_stall   <= 0;
      out_stall  <= 0;
    end else begin
      // a request that is not granted stays unchanged
      if (in_hold && (!in_valid || {in_slot, in_word} != in_last || in_wdata != in_last_data))
        fail("port 0 request changed before grant");
      if (out_hold && (!out_valid || {out_slot, out_word} != out_last))
        fail("port 1 request changed before grant");
      in_hold      <= in_valid && !in_ready;
      out_hold     <= out_valid && !out_ready;
      in_last      <= {in_slot, in_word};
      in_last_data <= in_wdata;
      out_last     <= {out_slot, out_word};

      if (in_valid && in_ready) begin
        slot_mem[in_slot][in_word] = in_wdata;
        in_words++;
      end

      line_valid <= {line_valid[RD_LAT-2:0], out_valid && out_ready};
      for (int i = RD_LAT - 1; i > 0; i--) line_data[i] <= line_data[i-1];
      if (out_valid && out_ready) begin
        line_data[0] <= slot_mem[out_slot][out_word];
        out_words++;
      end

      // grants for the next cycle, with occasional long stalls
      if (in_stall > 0) begin
        in_stall <= in_stall - 1;
        in_grant <= 1'b0;
      end else if (rnd(1000) < stall_pct * 10) begin
        in_stall <= rnd(stall_max) + 1;
        in_grant <= 1'b0;
      end else begin
        in_grant <= rnd(100) < in_ready_pct;
      end
      if (out_stall > 0) begin
        out_stall <= out_stall - 1;
        out_grant <= 1'b0;
      end else if (rnd(1000) < stall_pct * 10) begin
        out_stall <= rnd(stall_max) + 1;
        out_grant <= 1'b0;
      end else begin
        out_grant <= rnd(100) < out_ready_pct;
      end
    end
  end

  assign out_rd_valid = line_valid[RD_LAT-1];
  assign out_rd_data  = line_data[RD_LAT-1];

endmodule
