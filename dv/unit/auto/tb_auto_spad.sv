// Scratchpad model of one word client port, with random backpressure.
module tb_auto_spad #(
    parameter int LOGN_MAX = 14
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                req_valid,
    output logic                req_ready,
    input  logic                req_write,
    input  logic [         3:0] req_slot,
    input  logic [LOGN_MAX-4:0] req_word,
    input  logic [       255:0] req_wdata,
    output logic                rd_valid,
    output logic [       255:0] rd_data
);

  localparam int SLOTS = 16;
  localparam int SLOT_WORDS = 1 << (LOGN_MAX - 3);
  localparam int RD_LAT = 3;

  logic [255:0] mem[SLOTS][SLOT_WORDS];

  // ready: a percentage per cycle, and stalls of up to stall_max cycles
  int ready_percent = 100;
  int stall_percent = 0;
  int stall_max = 1;
  int stall_left = 0;

  // counts for the bench
  longint cycle = 0;
  longint read_grants = 0;
  longint write_grants = 0;
  int errors = 0;

  longint unsigned rng = 64'h0123_4567_89AB_CDEF;

  function automatic int unsigned rnd();
    rng = rng ^ (rng >> 12);
    rng = rng ^ (rng << 25);
    rng = rng ^ (rng >> 27);
    return int'((rng * 64'h2545F4914F6CDD1D) >> 32);
  endfunction

  function automatic void seed(longint unsigned value);
    rng = value * 64'h9E3779B97F4A7C15 + 64'd1234567;
    if (rng == 0) rng = 1;
    for (int k = 0; k < 8; k++) void'(rnd());
  endfunction

  function automatic void error(string what);
    errors++;
    $display("FAIL cycle %0d: scratchpad: %s", cycle, what);
  endfunction

  // reads in flight, oldest first
  logic         pipe_valid[RD_LAT];
  logic [255:0] pipe_data [RD_LAT];

  // The data lines carry noise between reads, so that data taken without
  // rd_valid shows up as a wrong word.
  logic [ 31:0] noise;

  assign rd_valid = pipe_valid[RD_LAT-1];
  assign rd_data  = pipe_valid[RD_LAT-1] ? pipe_data[RD_LAT-1] : {8{noise}};

  // request held from the last cycle that was not granted
  logic         held;
  logic         held_write;
  logic [  3:0] held_slot;
  logic [LOGN_MAX-4:0] held_word;
  logic [255:0] held_wdata;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    noise <= rnd();
    if (!rst_n) begin
      for (int s = 0; s < RD_LAT; s++) pipe_valid[s] <= 1'b0;
      req_ready  <= 1'b0;
      held       <= 1'b0;
      stall_left = 0;
    end else begin
      logic granted;
      logic [255:0] data;

      // requests must not change or go away before their grant
      if (held) begin
        if (!req_valid) error("request withdrawn before its grant");
        else if (req_write !== held_write || req_slot !== held_slot || req_word !== held_word)
          error($sformatf("held request changed: %s slot %0d word %0d became %s slot %0d word %0d",
                          held_write ? "write" : "read", held_slot, held_word,
                          req_write ? "write" : "read", req_slot, req_word));
        else if (req_write && req_wdata !== held_wdata) error("held write data changed");
      end
      if (req_valid && (^{req_write, req_slot, req_word} === 1'bx))
        error("request with unknown fields");

      granted = req_valid && req_ready;
      data = 'x;
      if (granted) begin
        if (req_write) begin
          write_grants++;
          mem[req_slot][req_word] = req_wdata;
        end else begin
          read_grants++;
          data = mem[req_slot][req_word];
        end
      end
      held <= req_valid && !req_ready;
      held_write <= req_write;
      held_slot <= req_slot;
      held_word <= req_word;
      held_wdata <= req_wdata;

      pipe_valid[0] <= granted && !req_write;
      pipe_data[0]  <= data;
      for (int s = 1; s < RD_LAT; s++) begin
        pipe_valid[s] <= pipe_valid[s-1];
        pipe_data[s]  <= pipe_data[s-1];
      end

      if (stall_left > 0) begin
        stall_left--;
        req_ready <= 1'b0;
      end else begin
        if (int'(rnd() % 100) < stall_percent) stall_left = 1 + int'(rnd() % stall_max);
        req_ready <= int'(rnd() % 100) < ready_percent;
      end
    end
  end

endmodule
