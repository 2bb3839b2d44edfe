// NTT occupancy counters for the utilization measurement.
module sm_perf_mon (
  input clk,
  input rst_n,
  input spad_own,
  input pass_done
);

  longint unsigned busy_cycles;
  longint unsigned passes;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  longint unsigned cycle;
  bit started;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_cycles <= 0;
      passes      <= 0;
      cycle       <= 0;
      started     <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (spad_own) begin
        busy_cycles <= busy_cycles + 1;
        if (!started) begin
          started     <= 1'b1;
          first_cycle <= cycle;
        end
      end
      if (pass_done) begin
        passes     <= passes + 1;
        last_cycle <= cycle;
      end
    end
  end

  final begin
    $display("PERF ntt_passes %0d ntt_busy_cycles %0d ntt_first %0d ntt_last %0d", passes,
             busy_cycles, first_cycle, last_cycle);
  end

endmodule

bind sm_ntt sm_perf_mon u_perf_mon (
  .clk      (clk),
  .rst_n    (rst_n),
  .spad_own (spad_own),
  .pass_done(pass_done)
);
