// AUTO limb pass: writes sigma_g of one limb slot to another slot. The source
// limb is first copied in word order into eight 32-bit lane RAMs, then drained
// as a gather. Output coefficient r = 8v + j comes from e = r h mod 2N, which
// sits in lane RAM (j h) mod 8, so every drain cycle reads each lane RAM once at
// its own address and routes the lanes by a permutation fixed for the pass.
// pass_done follows the grant of the last write by one cycle. The scratchpad
// shows a write to every request granted after it, so any reader that sm_seq
// releases on pass_done sees the whole limb, and src may equal dst because
// every read is granted before the first write.
module sm_auto #(
    parameter LOGN_MAX = 14,
    // kept with the common unit parameter list that sm_defs.vh expects
    /* verilator lint_off UNUSEDPARAM */
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16,
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input clk,
    input rst_n,

    // pass queue head from sm_seq
    input               pass_valid,
    output              pass_ready,
    input  [       3:0] pass_src_slot,
    input  [       3:0] pass_dst_slot,
    input  [       4:0] pass_logn,
    input  [      31:0] pass_p,
    input  [LOGN_MAX:0] pass_h,
    output              pass_done,
    // the port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input               abort,
    /* verilator lint_on SYMRSVDWORD */
    output              idle,

    // scratchpad client port
    output                sp_req_valid,
    input                 sp_req_ready,
    output                sp_req_write,
    output [         3:0] sp_req_slot,
    output [LOGN_MAX-4:0] sp_req_word,
    output [       255:0] sp_req_wdata,
    input                 sp_rd_valid,
    input  [       255:0] sp_rd_data
);

  // the shared definitions are included whole, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = WORD_COEFS;
  localparam LANE_W = 3;
  localparam INDEX_W = LOGN_MAX + 1;
  localparam OUT_DEPTH_LOG2 = 2;
  localparam [OUT_DEPTH_LOG2:0] OUT_DEPTH = 1 << OUT_DEPTH_LOG2;
  localparam INFLIGHT_W = 3;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_FILL = 2'd1;
  localparam [STATE_W-1:0] ST_DRAIN = 2'd2;

  integer k;
  integer j;

  // pass registers
  reg [STATE_W-1:0] state_reg;
  reg done_reg;
  reg [SLOT_W-1:0] src_slot_reg;
  reg [SLOT_W-1:0] dst_slot_reg;
  reg [COEF_W-1:0] p_reg;
  reg [INDEX_W-1:0] h_reg;
  reg [INDEX_W-1:0] mask_reg;
  reg [INDEX_W-1:0] step_reg;
  reg [WIDX_W-1:0] last_word_reg;
  reg [WIDX_W:0] sign_bit_reg;

  // fill
  reg rd_active_reg;
  reg [WIDX_W-1:0] rd_word_reg;
  reg [INFLIGHT_W-1:0] rd_inflight_reg;
  reg [WIDX_W-1:0] fill_word_reg;
  reg fill_full_reg;

  // lane set-up
  reg setup_active_reg;
  reg [LANE_W-1:0] setup_lane_reg;
  reg [INDEX_W-1:0] setup_index_reg;

  // gather: source index per lane RAM and source lane per output lane
  reg [INDEX_W-1:0] gen_reg[0:LANES-1];
  reg [LANE_W-1:0] route_reg[0:LANES-1];

  // drain
  reg drain_active_reg;
  reg [WIDX_W-1:0] drain_word_reg;
  reg s1_valid_reg;
  reg [LANES-1:0] s1_sign_reg;
  reg [WIDX_W-1:0] out_word_reg;

  // request register
  reg req_valid_reg;
  reg req_write_reg;
  reg [SLOT_W-1:0] req_slot_reg;
  reg [WIDX_W-1:0] req_word_reg;
  reg [WORD_W-1:0] req_wdata_reg;

  wire out_valid;
  wire [WORD_W-1:0] out_data;
  wire [OUT_DEPTH_LOG2:0] out_count;
  // room is guaranteed by the credit check, the checker watches it
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire filling = state_reg == ST_FILL;
  wire draining = state_reg == ST_DRAIN;
  wire accept = pass_valid && pass_ready;
  wire req_free = !req_valid_reg || sp_req_ready;
  wire req_grant = req_valid_reg && sp_req_ready;
  wire read_grant = req_grant && !req_write_reg;
  wire write_grant = req_grant && req_write_reg;
  wire last_write = write_grant && req_word_reg == last_word_reg;

  wire load_read = filling && rd_active_reg && req_free && !abort;
  wire load_write = draining && out_valid && req_free && !abort;
  wire fill_write = filling && sp_rd_valid;
  wire fill_last = fill_write && fill_word_reg == last_word_reg;
  wire setup_load = filling && setup_active_reg;
  wire drain_start = filling && fill_full_reg && !setup_active_reg;

  // A drain read is issued only while the output queue has room for it and
  // for the word still in stage 1, so the queue never overflows.
  wire [OUT_DEPTH_LOG2:0] out_credit = out_count + {{OUT_DEPTH_LOG2{1'b0}}, s1_valid_reg};
  wire credit_ok = out_credit < OUT_DEPTH;
  wire drain_issue = draining && drain_active_reg && credit_ok && !abort;

  // pass decode
  wire [5:0] mask_shift = {1'b0, pass_logn} + 6'd1;
  wire [INDEX_W-1:0] pass_mask = ~({INDEX_W{1'b1}} << mask_shift);
  wire [INDEX_W-1:0] pass_step = {pass_h[INDEX_W-4:0], 3'b000} & pass_mask;
  wire [WIDX_W-1:0] pass_last_word = pass_mask[INDEX_W-1:4];
  wire [WIDX_W:0] pass_sign_bit = pass_mask[INDEX_W-1:3] ^ {1'b0, pass_last_word};

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg <= ST_IDLE;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= last_write;
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            state_reg <= ST_FILL;
          end
        end
        ST_FILL: begin
          if (drain_start) begin
            state_reg <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (last_write) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      src_slot_reg  <= pass_src_slot;
      dst_slot_reg  <= pass_dst_slot;
      p_reg         <= pass_p;
      h_reg         <= pass_h;
      mask_reg      <= pass_mask;
      step_reg      <= pass_step;
      last_word_reg <= pass_last_word;
      sign_bit_reg  <= pass_sign_bit;
    end
  end

  // fill reads, in word order
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rd_active_reg <= 1'b0;
    end else if (accept) begin
      rd_active_reg <= 1'b1;
    end else if (load_read && rd_word_reg == last_word_reg) begin
      rd_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      rd_word_reg <= {WIDX_W{1'b0}};
    end else if (load_read) begin
      rd_word_reg <= rd_word_reg + 1'b1;
    end
  end

  // Reads still in the scratchpad are counted through an abort, because idle
  // must wait for their data.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_inflight_reg <= {INFLIGHT_W{1'b0}};
    end else if (read_grant && !sp_rd_valid) begin
      rd_inflight_reg <= rd_inflight_reg + 1'b1;
    end else if (!read_grant && sp_rd_valid) begin
      rd_inflight_reg <= rd_inflight_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      fill_word_reg <= {WIDX_W{1'b0}};
    end else if (fill_write) begin
      fill_word_reg <= fill_word_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || accept) begin
      fill_full_reg <= 1'b0;
    end else if (fill_last) begin
      fill_full_reg <= 1'b1;
    end
  end

  // lane set-up during the fill
  // Step j visits e = j h mod 2N. Its low three bits name the lane RAM that
  // output lane j reads, and e is that RAM's first source index.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      setup_active_reg <= 1'b0;
    end else if (accept) begin
      setup_active_reg <= 1'b1;
    end else if (setup_load && setup_lane_reg == {LANE_W{1'b1}}) begin
      setup_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      setup_lane_reg  <= {LANE_W{1'b0}};
      setup_index_reg <= {INDEX_W{1'b0}};
    end else if (setup_load) begin
      setup_lane_reg  <= setup_lane_reg + 1'b1;
      setup_index_reg <= (setup_index_reg + h_reg) & mask_reg;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LANES; k = k + 1) begin
      if (setup_load && setup_index_reg[LANE_W-1:0] == k[LANE_W-1:0]) begin
        gen_reg[k] <= setup_index_reg;
      end else if (drain_issue) begin
        gen_reg[k] <= (gen_reg[k] + step_reg) & mask_reg;
      end
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < LANES; j = j + 1) begin
      if (setup_load && setup_lane_reg == j[LANE_W-1:0]) begin
        route_reg[j] <= setup_index_reg[LANE_W-1:0];
      end
    end
  end

  // drain reads
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      drain_active_reg <= 1'b0;
    end else if (drain_start) begin
      drain_active_reg <= 1'b1;
    end else if (drain_issue && drain_word_reg == last_word_reg) begin
      drain_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (drain_start) begin
      drain_word_reg <= {WIDX_W{1'b0}};
    end else if (drain_issue) begin
      drain_word_reg <= drain_word_reg + 1'b1;
    end
  end

  // lane RAMs
  wire [LANES*WIDX_W-1:0] lane_addr;
  wire [       LANES-1:0] lane_sign;
  wire [       LANES-1:0] lane_en;
  wire [LANES*COEF_W-1:0] lane_rdata;
  wire [LANES*COEF_W-1:0] lane_value;

  genvar gk;

  generate
    for (gk = 0; gk < LANES; gk = gk + 1) begin : g_lane
      wire [COEF_W-1:0] rdata = lane_rdata[gk*COEF_W+:COEF_W];

      assign lane_addr[gk*WIDX_W+:WIDX_W] = fill_write ? fill_word_reg :
          gen_reg[gk][INDEX_W-2:3] & last_word_reg;
      assign lane_sign[gk] = |(gen_reg[gk][INDEX_W-1:3] & sign_bit_reg);
      assign lane_en[gk] = fill_write || drain_issue;

      sm_ram_sp #(
          .WIDTH (COEF_W),
          .DEPTH (SLOT_WORDS),
          .ADDR_W(WIDX_W)
      ) u_ram (
          .clk  (clk),
          .en   (lane_en[gk]),
          .we   (fill_write),
          .addr (lane_addr[gk*WIDX_W+:WIDX_W]),
          .wdata(sp_rd_data[gk*COEF_W+:COEF_W]),
          .rdata(lane_rdata[gk*COEF_W+:COEF_W])
      );

      // negation past N, zero stays zero
      assign lane_value[gk*COEF_W+:COEF_W] = (s1_sign_reg[gk] && rdata != {COEF_W{1'b0}}) ?
          p_reg - rdata : rdata;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= drain_issue;
    end
  end

  always @(posedge clk) begin
    if (drain_issue) begin
      s1_sign_reg <= lane_sign;
    end
  end

  // lane routing
  reg [WORD_W-1:0] routed;

  always @(*) begin
    for (j = 0; j < LANES; j = j + 1) begin
      routed[j*COEF_W+:COEF_W] = lane_value[route_reg[j]*COEF_W+:COEF_W];
    end
  end

  sm_fifo #(
      .WIDTH     (WORD_W),
      .DEPTH_LOG2(OUT_DEPTH_LOG2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n && !abort),
      .in_valid (s1_valid_reg),
      .in_ready (out_in_ready),
      .in_data  (routed),
      .out_valid(out_valid),
      .out_ready(load_write),
      .out_data (out_data),
      .count    (out_count)
  );

  always @(posedge clk) begin
    if (drain_start) begin
      out_word_reg <= {WIDX_W{1'b0}};
    end else if (load_write) begin
      out_word_reg <= out_word_reg + 1'b1;
    end
  end

  // request register, held until granted, also through an abort
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (req_free) begin
      req_valid_reg <= load_read || load_write;
    end
  end

  always @(posedge clk) begin
    if (load_read) begin
      req_write_reg <= 1'b0;
      req_slot_reg  <= src_slot_reg;
      req_word_reg  <= rd_word_reg;
    end else if (load_write) begin
      req_write_reg <= 1'b1;
      req_slot_reg  <= dst_slot_reg;
      req_word_reg  <= out_word_reg;
      req_wdata_reg <= out_data;
    end
  end

  assign pass_ready = state_reg == ST_IDLE && !abort;
  assign pass_done = done_reg && !abort;
  assign idle = state_reg == ST_IDLE && !req_valid_reg && rd_inflight_reg == {INFLIGHT_W{1'b0}};

  assign sp_req_valid = req_valid_reg;
  assign sp_req_write = req_write_reg;
  assign sp_req_slot = req_slot_reg;
  assign sp_req_word = req_word_reg;
  assign sp_req_wdata = req_wdata_reg;

endmodule
