// One scratchpad port of sm_mac: read sequence, write queue and read data queue.
// The request register is loaded only when it is empty or its request is being
// accepted, so a request is held until granted. Writes go first. A read is
// issued only while the data queue has room for it and for every read still in
// flight, so returning data never finds the queue full.
module sm_mac_port #(
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter BUTTERFLIES = 16
) (
    input clk,
    input rst_n,
    input flush,
    input stop,

    // read sequence of a pass
    input                start,
    input [         1:0] rd_steps,
    input [         3:0] rd_slot0,
    input [         3:0] rd_slot1,
    input [LOGN_MAX-4:0] last_word,

    // write queue
    input                 wr_valid,
    output                wr_ready,
    input  [         3:0] wr_slot,
    input  [LOGN_MAX-4:0] wr_word,
    input  [       255:0] wr_data,

    // read data queue
    output         rsp_valid,
    input          rsp_pop,
    output [255:0] rsp_data,

    // scratchpad client port
    output                sp_req_valid,
    input                 sp_req_ready,
    output                sp_req_write,
    output [         3:0] sp_req_slot,
    output [LOGN_MAX-4:0] sp_req_word,
    output [       255:0] sp_req_wdata,
    input                 sp_rd_valid,
    input  [       255:0] sp_rd_data,

    output wr_accepted,
    output busy
);

  // The shared definitions carry constants and helpers this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam RSP_DEPTH_LOG2 = 3;
  localparam RSP_DEPTH = 1 << RSP_DEPTH_LOG2;
  localparam WRQ_DEPTH_LOG2 = 1;
  localparam WRQ_W = SLOT_W + WIDX_W + WORD_W;
  localparam CREDIT_W = RSP_DEPTH_LOG2 + 1;

  wire                    queue_rst_n = rst_n && !flush;

  // read sequence
  reg                     rd_active_reg;
  reg                     rd_step_reg;
  reg  [      WIDX_W-1:0] rd_word_reg;

  // request register
  reg                     req_valid_reg;
  reg                     req_write_reg;
  reg  [      SLOT_W-1:0] req_slot_reg;
  reg  [      WIDX_W-1:0] req_word_reg;
  reg  [      WORD_W-1:0] req_wdata_reg;

  // reads issued and not yet returned
  reg  [    CREDIT_W-1:0] inflight_reg;

  wire                    wrq_valid;
  wire [       WRQ_W-1:0] wrq_data;
  wire [RSP_DEPTH_LOG2:0] rsp_count;

  // Read credit keeps the data queue from overflowing, so its ready is only
  // watched by the checker. The write queue count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    rsp_in_ready;
  wire [WRQ_DEPTH_LOG2:0] wrq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                    req_free = !req_valid_reg || sp_req_ready;
  wire                    credit_ok = ({1'b0, inflight_reg} + {1'b0, rsp_count}) < RSP_DEPTH;
  wire                    load_write = req_free && !stop && wrq_valid;
  wire                    load_read = req_free && !stop && !wrq_valid && rd_active_reg && credit_ok;
  wire                    rd_last_step = rd_step_reg || !rd_steps[1];
  wire                    rd_last = rd_last_step && rd_word_reg == last_word;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_active_reg <= 1'b0;
      rd_step_reg   <= 1'b0;
      rd_word_reg   <= {WIDX_W{1'b0}};
    end else if (start) begin
      rd_active_reg <= |rd_steps;
      rd_step_reg   <= !rd_steps[0];
      rd_word_reg   <= {WIDX_W{1'b0}};
    end else if (load_read) begin
      if (rd_last) begin
        rd_active_reg <= 1'b0;
      end
      if (rd_last_step) begin
        rd_step_reg <= !rd_steps[0];
        rd_word_reg <= rd_word_reg + 1'b1;
      end else begin
        rd_step_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (req_free) begin
      req_valid_reg <= load_write || load_read;
    end
  end

  always @(posedge clk) begin
    if (load_write) begin
      req_write_reg <= 1'b1;
      req_slot_reg  <= wrq_data[WRQ_W-1-:SLOT_W];
      req_word_reg  <= wrq_data[WORD_W+:WIDX_W];
      req_wdata_reg <= wrq_data[WORD_W-1:0];
    end else if (load_read) begin
      req_write_reg <= 1'b0;
      req_slot_reg  <= rd_step_reg ? rd_slot1 : rd_slot0;
      req_word_reg  <= rd_word_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {CREDIT_W{1'b0}};
    end else if (load_read && !sp_rd_valid) begin
      inflight_reg <= inflight_reg + 1'b1;
    end else if (!load_read && sp_rd_valid) begin
      inflight_reg <= inflight_reg - 1'b1;
    end
  end

  sm_fifo #(
      .WIDTH     (WRQ_W),
      .DEPTH_LOG2(WRQ_DEPTH_LOG2)
  ) u_wrq (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .in_valid (wr_valid),
      .in_ready (wr_ready),
      .in_data  ({wr_slot, wr_word, wr_data}),
      .out_valid(wrq_valid),
      .out_ready(load_write),
      .out_data (wrq_data),
      .count    (wrq_count)
  );

  sm_fifo #(
      .WIDTH     (WORD_W),
      .DEPTH_LOG2(RSP_DEPTH_LOG2)
  ) u_rsp (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .in_valid (sp_rd_valid),
      .in_ready (rsp_in_ready),
      .in_data  (sp_rd_data),
      .out_valid(rsp_valid),
      .out_ready(rsp_pop),
      .out_data (rsp_data),
      .count    (rsp_count)
  );

  assign sp_req_valid = req_valid_reg;
  assign sp_req_write = req_write_reg;
  assign sp_req_slot = req_slot_reg;
  assign sp_req_word = req_word_reg;
  assign sp_req_wdata = req_wdata_reg;

  assign wr_accepted = req_valid_reg && sp_req_ready && req_write_reg;
  assign busy = req_valid_reg || inflight_reg != {CREDIT_W{1'b0}};

endmodule
