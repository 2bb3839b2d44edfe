// Assertions of sm_auto, bound into every instance.
module sm_auto_chk #(
    parameter LOGN_MAX = 14
) (
    input                clk,
    input                rst_n,
    input                pass_valid,
    input                pass_ready,
    input [         3:0] pass_src_slot,
    input [         3:0] pass_dst_slot,
    input [         4:0] pass_logn,
    input [        31:0] pass_p,
    input [  LOGN_MAX:0] pass_h,
    input                pass_done,
    input                abort,
    input                idle,
    input                sp_req_valid,
    input                sp_req_ready,
    input                sp_req_write,
    input [         3:0] sp_req_slot,
    input [LOGN_MAX-4:0] sp_req_word,
    input [       255:0] sp_req_wdata,
    input                sp_rd_valid,
    input [       255:0] sp_rd_data,

    // internals
    input                      filling,
    input                      draining,
    input                      fill_write,
    input                      drain_issue,
    input [      LOGN_MAX-4:0] drain_word_reg,
    input [               7:0] lane_en,
    input [8*(LOGN_MAX-3)-1:0] lane_addr,
    input [               7:0] lane_sign,
    input [               2:0] route_reg      [0:7],
    input                      s1_valid_reg,
    input                      out_in_ready,
    input [               2:0] rd_inflight_reg
);

  localparam LANES = 8;
  localparam COEF_W = 32;
  localparam WIDX_W = LOGN_MAX - 3;
  localparam INDEX_W = LOGN_MAX + 1;
  localparam N_MAX = 1 << LOGN_MAX;
  localparam SPAD_RD_LAT = 3;

  // the pass as accepted
  logic [        4:0] logn_q;
  logic [       31:0] p_q;
  logic [INDEX_W-1:0] h_q;
  logic [        3:0] src_q;
  logic [        3:0] dst_q;
  int                 words_q;

  // progress of the pass
  int                 open_passes;
  int                 reads_granted;
  int                 reads_returned;
  logic               writes_started;
  int                 writes_granted;
  int                 drain_reads;
  int                 abort_quiet;
  logic [       31:0] shadow                               [0:N_MAX-1];
  logic [  N_MAX-1:0] read_seen;

  wire                accept = pass_valid && pass_ready;
  wire                grant = sp_req_valid && sp_req_ready;
  wire                read_grant = grant && !sp_req_write;
  wire                write_grant = grant && sp_req_write;

  function automatic int unsigned source_index(input int unsigned word, input int unsigned lane,
                                               input logic [INDEX_W-1:0] h, input logic [4:0] logn);
    longint unsigned r;
    r = 64'(8 * word + lane);
    return int'((r * 64'(h)) % (64'd2 << logn));
  endfunction

  function automatic logic [31:0] signed_value(input logic [31:0] x, input logic negate,
                                               input logic [31:0] p);
    if (!negate || x == 32'd0) return x;
    return p - x;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      open_passes <= 0;
    end else begin
      open_passes <= open_passes + (accept ? 1 : 0) - (pass_done ? 1 : 0);
    end
    if (!rst_n || !abort || sp_req_valid) begin
      abort_quiet <= 0;
    end else begin
      abort_quiet <= abort_quiet + 1;
    end
  end

  // keep the source limb and the drain reads of the pass
  always @(posedge clk) begin
    if (accept) begin
      logn_q         <= pass_logn;
      p_q            <= pass_p;
      h_q            <= pass_h;
      src_q          <= pass_src_slot;
      dst_q          <= pass_dst_slot;
      words_q        <= 1 << (pass_logn - 3);
      reads_granted  <= 0;
      reads_returned <= 0;
      writes_started <= 1'b0;
      writes_granted <= 0;
      drain_reads    <= 0;
      for (int c = 0; c < N_MAX; c++) read_seen[c] <= 1'b0;
    end else begin
      if (read_grant) reads_granted <= reads_granted + 1;
      if (write_grant) writes_granted <= writes_granted + 1;
      if (sp_req_valid && sp_req_write) writes_started <= 1'b1;
      if (sp_rd_valid && filling) begin
        for (int l = 0; l < LANES; l++) begin
          shadow[8*reads_returned+l] <= sp_rd_data[l*COEF_W+:COEF_W];
        end
        reads_returned <= reads_returned + 1;
      end
      if (drain_issue) begin
        drain_reads <= drain_reads + 1;
        for (int k = 0; k < LANES; k++) begin
          read_seen[8*lane_addr[k*WIDX_W+:WIDX_W]+k] <= 1'b1;
        end
      end
    end
  end

  // drain read of every lane RAM against the definition, for word drain_word_reg
  logic index_ok;
  logic sign_ok;
  logic once_ok;
  logic route_ok;

  always_comb begin
    int unsigned e;
    int unsigned n;
    int unsigned k;
    int unsigned c;
    logic [LANES-1:0] used;
    n = 1 << logn_q;
    index_ok = 1'b1;
    sign_ok = 1'b1;
    once_ok = 1'b1;
    route_ok = 1'b1;
    used = '0;
    for (int j = 0; j < LANES; j++) begin
      e = source_index(int'(drain_word_reg), j, h_q, logn_q);
      k = 32'(route_reg[j]);
      c = 8 * int'(lane_addr[k*WIDX_W+:WIDX_W]) + k;
      if (c != e % n) index_ok = 1'b0;
      if (lane_sign[k] != (e >= n)) sign_ok = 1'b0;
      if (read_seen[c]) once_ok = 1'b0;
      if (route_reg[j] != 3'((j * h_q) % 8)) route_ok = 1'b0;
      used[route_reg[j]] = 1'b1;
    end
    if (used != '1) route_ok = 1'b0;
  end

  // every write word against the definition, from the kept source limb
  logic value_ok;

  always_comb begin
    int unsigned e;
    int unsigned n;
    n = 1 << logn_q;
    value_ok = 1'b1;
    for (int j = 0; j < LANES; j++) begin
      e = source_index(int'(sp_req_word), j, h_q, logn_q);
      if (sp_req_wdata[j*COEF_W+:COEF_W] != signed_value(shadow[e%n], e >= n, p_q)) value_ok = 1'b0;
    end
  end

  // pass queue
  a_pass_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> pass_logn >= 5'd3 && pass_logn <= 5'(LOGN_MAX) && pass_h[0] &&
               (INDEX_W'(pass_h) >> (pass_logn + 5'd1)) == '0);

  a_no_accept_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !pass_ready);

  a_no_done_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !pass_done);

  // one pass at a time, done exactly once, after its last write; the next pass
  // may be accepted in the cycle of the previous one's done
  a_accept_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> open_passes == 0 || (open_passes == 1 && pass_done));

  a_done_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> open_passes == 1);

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_done |-> writes_granted == words_q && drain_reads == words_q);

  a_done_after_last_write :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> $past(
      write_grant && 32'(sp_req_word) == 32'(words_q - 1)
  ));

  // scratchpad requests: held until granted, reads then writes, in word order
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sp_req_valid && !sp_req_ready |=> sp_req_valid && $stable(
      sp_req_write
  ) && $stable(
      sp_req_slot
  ) && $stable(
      sp_req_word
  ) && (!sp_req_write || $stable(
      sp_req_wdata
  )));

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_grant && open_passes == 1 |-> sp_req_slot == src_q && 32'(sp_req_word) == reads_granted);

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_grant && open_passes == 1 |-> sp_req_slot == dst_q && 32'(sp_req_word) == writes_granted &&
      reads_returned == words_q);

  a_no_stray_data :
  assert property (@(posedge clk) disable iff (!rst_n) sp_rd_valid |-> rd_inflight_reg != 3'd0);

  // full rate: no gap between the first and the last request of each phase
  a_fill_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    filling && !abort && reads_granted > 0 && reads_granted < words_q |-> sp_req_valid);

  a_drain_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    draining && !abort && writes_started && writes_granted < words_q |-> sp_req_valid);

  // one read per lane RAM and drain cycle, and nothing else in the drain
  a_drain_reads_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_issue |-> lane_en == 8'hff && !fill_write);

  a_drain_only_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    draining && !drain_issue |-> lane_en == 8'h00);

  // the gather follows the definition
  a_route_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> route_ok);

  a_source_index :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> index_ok);

  a_source_sign :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> sign_ok);

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> once_ok);

  // eight distinct coefficients per drain read, so N of them cover the limb
  a_read_all :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> 8 * drain_reads == 1 << logn_q);

  a_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_grant && open_passes == 1 && !abort |-> value_ok);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_reg |-> out_in_ready);

  // abort
  a_abort_no_new_request :
  assert property (@(posedge clk) disable iff (!rst_n) abort && !sp_req_valid |=> !sp_req_valid);

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort && abort_quiet >= SPAD_RD_LAT |-> idle);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !sp_req_valid && rd_inflight_reg == 3'd0 && !filling && !draining);

  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) pass_done);

  c_in_place :
  cover property (@(posedge clk) disable iff (!rst_n) pass_done && src_q == dst_q);

  c_drain_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
    draining && sp_req_valid && sp_req_write && !sp_req_ready);

  c_abort_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) abort && draining);

endmodule

bind sm_auto sm_auto_chk #(
    .LOGN_MAX(LOGN_MAX)
) u_sm_auto_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pass_valid     (pass_valid),
    .pass_ready     (pass_ready),
    .pass_src_slot  (pass_src_slot),
    .pass_dst_slot  (pass_dst_slot),
    .pass_logn      (pass_logn),
    .pass_p         (pass_p),
    .pass_h         (pass_h),
    .pass_done      (pass_done),
    .abort          (abort),
    .idle           (idle),
    .sp_req_valid   (sp_req_valid),
    .sp_req_ready   (sp_req_ready),
    .sp_req_write   (sp_req_write),
    .sp_req_slot    (sp_req_slot),
    .sp_req_word    (sp_req_word),
    .sp_req_wdata   (sp_req_wdata),
    .sp_rd_valid    (sp_rd_valid),
    .sp_rd_data     (sp_rd_data),
    .filling        (filling),
    .draining       (draining),
    .fill_write     (fill_write),
    .drain_issue    (drain_issue),
    .drain_word_reg (drain_word_reg),
    .lane_en        (lane_en),
    .lane_addr      (lane_addr),
    .lane_sign      (lane_sign),
    .route_reg      (route_reg),
    .s1_valid_reg   (s1_valid_reg),
    .out_in_ready   (out_in_ready),
    .rd_inflight_reg(rd_inflight_reg)
);
