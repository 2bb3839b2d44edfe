// Command ring engine. For each ring entry we fetch the descriptor through
// sm_dma, hand the command to sm_seq and wait for its status, then write the
// completion record once the completion ring has room and advance both rings.
// A non-DONE record halts the ring until RESUME, and a failed record write
// stops the engine as FATAL until FATAL_CLEAR, which writes the same record to
// the same slot again.
module sm_cmd_ring #(
    parameter BUTTERFLIES = 16,
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter AXI_ADDR_W = 40
) (
    input clk,
    input rst_n,

    // ring configuration from the register block
    input                  enable,
    input                  resume,
    input                  fatal_clear,
    input [AXI_ADDR_W-1:0] cmd_base,
    input [          11:0] cmd_mask,
    input [          11:0] cmd_mask_next,
    input [          11:0] cmd_tail,
    input [AXI_ADDR_W-1:0] cpl_base,
    input [          11:0] cpl_mask,
    input [          11:0] cpl_mask_next,
    input [          11:0] cpl_head,

    // ring state
    output [11:0] cmd_head,
    output [11:0] cpl_tail,
    output        active,
    output        running,
    output        halted,
    output        fatal,
    output        irq_record,
    output        irq_halt,
    output        irq_fatal,

    // descriptor fetch and record write
    output                  d_rd_valid,
    input                   d_rd_ready,
    output [AXI_ADDR_W-1:0] d_rd_addr,
    input                   d_rdata_valid,
    // reserved descriptor bytes and address bits above AXI_ADDR_W are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  [         255:0] d_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input                   d_rd_done,
    input                   d_rd_err,
    output                  d_wr_valid,
    input                   d_wr_ready,
    output [AXI_ADDR_W-1:0] d_wr_addr,
    output [         255:0] d_wr_data,
    input                   d_wr_done,
    input                   d_wr_err,
    output                  dma_err_clear,
    input                   dma_err_valid,
    input  [AXI_ADDR_W-1:0] dma_err_addr,
    input  [           1:0] dma_err_resp,
    input                   dma_err_write,

    // command to sm_seq
    output                  cmd_valid,
    input                   cmd_ready,
    output [           7:0] cmd_opcode,
    output [           2:0] cmd_set,
    output [AXI_ADDR_W-1:0] cmd_addr_a,
    output [AXI_ADDR_W-1:0] cmd_addr_b,
    output [AXI_ADDR_W-1:0] cmd_addr_key,
    output [AXI_ADDR_W-1:0] cmd_addr_out,
    output [          31:0] cmd_galois,
    input                   cpl_valid,
    output                  cpl_ready,
    input  [           1:0] cpl_status
);

  // The shared definitions carry constants and helpers this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = AXI_ADDR_W;
  localparam HI_W = AW - 32;
  localparam IDX_W = 12;
  localparam CYC_W = 32;

  // engine states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_CLEAR = 4'd1;
  localparam [STATE_W-1:0] S_FETCH = 4'd2;
  localparam [STATE_W-1:0] S_FETCH_WAIT = 4'd3;
  localparam [STATE_W-1:0] S_CMD = 4'd4;
  localparam [STATE_W-1:0] S_EXEC = 4'd5;
  localparam [STATE_W-1:0] S_ROOM = 4'd6;
  localparam [STATE_W-1:0] S_WRITE = 4'd7;
  localparam [STATE_W-1:0] S_WRITE_WAIT = 4'd8;
  localparam [STATE_W-1:0] S_FATAL = 4'd9;

  // descriptor fields, word 0 unless noted
  localparam DESC_OP_LO = 0;
  localparam DESC_SET_LO = 8;
  localparam DESC_TAG_LO = 32;
  localparam DESC_A_LO = 64;
  localparam DESC_B_LO = 128;
  localparam DESC_KEY_LO = 192;
  // word 1
  localparam DESC_OUT_LO = 0;
  localparam DESC_GALOIS_LO = 64;

  // ERR_INFO fields
  localparam ERR_VALID_BIT = 8;
  localparam ERR_WRITE_BIT = 4;

  reg  [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;

  // indices, each within its ring's size
  reg  [  IDX_W-1:0] cmd_head_reg;
  reg  [  IDX_W-1:0] cpl_tail_reg;
  wire [  IDX_W-1:0] head_step = (cmd_head_reg + 1'b1) & cmd_mask;
  wire [  IDX_W-1:0] tail_step = (cpl_tail_reg + 1'b1) & cpl_mask;
  wire               ring_pending = cmd_head_reg != cmd_tail;
  wire               cpl_room = tail_step != cpl_head;

  // flags
  reg                halted_reg;
  reg                fatal_reg;
  reg                retry_reg;
  reg                word_reg;
  reg                desc_err_reg;

  // descriptor and status
  reg  [        7:0] op_reg;
  reg  [        2:0] set_reg;
  reg  [       31:0] tag_reg;
  reg  [     AW-1:0] addr_a_reg;
  reg  [     AW-1:0] addr_b_reg;
  reg  [     AW-1:0] addr_key_reg;
  reg  [     AW-1:0] addr_out_reg;
  reg  [       31:0] galois_reg;
  reg  [        1:0] status_reg;
  reg  [  IDX_W-1:0] index_reg;

  // record fields captured at the first write request
  reg  [  CYC_W-1:0] cycles_reg;
  reg  [  CYC_W-1:0] rec_cycles_reg;
  reg  [       31:0] rec_err_lo_reg;
  reg  [       31:0] rec_err_hi_reg;
  reg  [       31:0] rec_err_reg;

  reg  [     AW-1:0] rd_addr_reg;
  reg  [     AW-1:0] wr_addr_reg;

  wire               start = enable && !halted_reg && !fatal_reg && ring_pending;
  wire               fetch_done = (state_reg == S_FETCH_WAIT) && d_rd_done;
  wire               write_done = (state_reg == S_WRITE_WAIT) && d_wr_done;
  wire               write_ok = write_done && !d_wr_err;
  wire               write_fail = write_done && d_wr_err;
  wire               first_write = (state_reg == S_ROOM) && cpl_room && !retry_reg;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (start) begin
          state_next = S_CLEAR;
        end
      end
      S_CLEAR: state_next = S_FETCH;
      S_FETCH: begin
        if (d_rd_ready) begin
          state_next = S_FETCH_WAIT;
        end
      end
      S_FETCH_WAIT: begin
        if (d_rd_done) begin
          state_next = d_rd_err ? S_ROOM : S_CMD;
        end
      end
      S_CMD: begin
        if (cmd_ready) begin
          state_next = S_EXEC;
        end
      end
      S_EXEC: begin
        if (cpl_valid) begin
          state_next = S_ROOM;
        end
      end
      S_ROOM: begin
        if (cpl_room) begin
          state_next = S_WRITE;
        end
      end
      S_WRITE: begin
        if (d_wr_ready) begin
          state_next = S_WRITE_WAIT;
        end
      end
      S_WRITE_WAIT: begin
        if (d_wr_done) begin
          state_next = d_wr_err ? S_FATAL : S_IDLE;
        end
      end
      S_FATAL: begin
        if (fatal_clear) begin
          state_next = S_ROOM;
        end
      end
      default: state_next = S_IDLE;
    endcase
  end

  // state and ring control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= S_IDLE;
      cmd_head_reg <= {IDX_W{1'b0}};
      cpl_tail_reg <= {IDX_W{1'b0}};
      halted_reg   <= 1'b0;
      fatal_reg    <= 1'b0;
      retry_reg    <= 1'b0;
    end else begin
      state_reg <= state_next;

      // A LOG2SIZE write that commits in the cycle of a record response
      // applies after the step. The index steps within the old size and then
      // loses its bits at and above the new one.
      if (write_ok) begin
        cmd_head_reg <= head_step & cmd_mask_next;
        cpl_tail_reg <= tail_step & cpl_mask_next;
      end else begin
        cmd_head_reg <= cmd_head_reg & cmd_mask_next;
        cpl_tail_reg <= cpl_tail_reg & cpl_mask_next;
      end

      // a halt raised in the same cycle as a RESUME write wins
      if (write_ok && (status_reg != ST_DONE)) begin
        halted_reg <= 1'b1;
      end else if (resume) begin
        halted_reg <= 1'b0;
      end

      if (write_fail) begin
        fatal_reg <= 1'b1;
      end else if ((state_reg == S_FATAL) && fatal_clear) begin
        fatal_reg <= 1'b0;
      end

      if (state_reg == S_CLEAR) begin
        retry_reg <= 1'b0;
      end else if (write_fail) begin
        retry_reg <= 1'b1;
      end
    end
  end

  // fetch address and cycle count
  wire [AW-1:0] desc_offset = {{(AW - IDX_W - 6) {1'b0}}, cmd_head_reg, 6'd0};
  wire [AW-1:0] rec_offset = {{(AW - IDX_W - 5) {1'b0}}, cpl_tail_reg, 5'd0};
  wire [CYC_W-1:0] cycles_step = (&cycles_reg) ? cycles_reg : cycles_reg + 1'b1;

  always @(posedge clk) begin
    if (state_reg == S_CLEAR) begin
      cycles_reg <= {CYC_W{1'b0}};
    end else begin
      cycles_reg <= cycles_step;
    end
  end

  always @(posedge clk) begin
    if (start && (state_reg == S_IDLE)) begin
      rd_addr_reg <= cmd_base + desc_offset;
      index_reg   <= cmd_head_reg;
    end
    if (state_reg == S_ROOM) begin
      wr_addr_reg <= cpl_base + rec_offset;
    end
  end

  // descriptor capture
  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg <= 1'b0;
    end else if (state_reg == S_CLEAR) begin
      word_reg <= 1'b0;
    end else if (d_rdata_valid) begin
      word_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (d_rdata_valid && !word_reg) begin
      op_reg       <= d_rdata[DESC_OP_LO+:OP_W];
      set_reg      <= d_rdata[DESC_SET_LO+:PSET_W];
      tag_reg      <= d_rdata[DESC_TAG_LO+:32];
      addr_a_reg   <= d_rdata[DESC_A_LO+:AW];
      addr_b_reg   <= d_rdata[DESC_B_LO+:AW];
      addr_key_reg <= d_rdata[DESC_KEY_LO+:AW];
    end
    if (d_rdata_valid && word_reg) begin
      addr_out_reg <= d_rdata[DESC_OUT_LO+:AW];
      galois_reg   <= d_rdata[DESC_GALOIS_LO+:GALOIS_W];
    end
  end

  // status from sm_seq, or AXI_ERROR for a failed fetch
  always @(posedge clk) begin
    if (fetch_done) begin
      desc_err_reg <= d_rd_err;
      status_reg   <= d_rd_err ? ST_AXI_ERROR : ST_DONE;
    end
    if ((state_reg == S_EXEC) && cpl_valid) begin
      status_reg <= cpl_status;
    end
  end

  // Assigned by slice, because padding by replication would be an empty
  // replication at AXI_ADDR_W = 64.
  reg [31:0] err_hi_word;

  always @(*) begin
    err_hi_word = 32'd0;
    err_hi_word[HI_W-1:0] = dma_err_addr[AW-1:32];
  end

  // record fields, frozen for a rewrite after FATAL_CLEAR
  wire err_report = (status_reg == ST_AXI_ERROR) && dma_err_valid;
  wire [31:0] err_info_word = (32'd1 << ERR_VALID_BIT) |
                              ({31'd0, dma_err_write} << ERR_WRITE_BIT) |
                              {30'd0, dma_err_resp};

  always @(posedge clk) begin
    if (first_write) begin
      rec_cycles_reg <= cycles_step;
      if (err_report) begin
        rec_err_lo_reg <= dma_err_addr[31:0];
        rec_err_hi_reg <= err_hi_word;
        rec_err_reg    <= err_info_word;
      end else begin
        rec_err_lo_reg <= 32'd0;
        rec_err_hi_reg <= 32'd0;
        rec_err_reg    <= 32'd0;
      end
    end
  end

  wire [31:0] rec_tag = desc_err_reg ? 32'd0 : tag_reg;
  wire [31:0] rec_info = {8'd0, 6'd0, status_reg, {(16 - IDX_W) {1'b0}}, index_reg};

  assign d_wr_data = {
    64'd0, rec_err_reg, rec_err_hi_reg, rec_err_lo_reg, rec_cycles_reg, rec_info, rec_tag
  };

  // outputs; handshake outputs are held low while rst_n is low
  assign d_rd_valid = rst_n && (state_reg == S_FETCH);
  assign d_rd_addr = rd_addr_reg;
  assign d_wr_valid = rst_n && (state_reg == S_WRITE);
  assign d_wr_addr = wr_addr_reg;
  assign dma_err_clear = rst_n && (state_reg == S_CLEAR);

  assign cmd_valid = rst_n && (state_reg == S_CMD);
  assign cmd_opcode = op_reg;
  assign cmd_set = set_reg;
  assign cmd_addr_a = addr_a_reg;
  assign cmd_addr_b = addr_b_reg;
  assign cmd_addr_key = addr_key_reg;
  assign cmd_addr_out = addr_out_reg;
  assign cmd_galois = galois_reg;
  assign cpl_ready = rst_n && (state_reg == S_EXEC);

  assign cmd_head = cmd_head_reg;
  assign cpl_tail = cpl_tail_reg;
  assign active = ring_pending || (state_reg != S_IDLE);
  assign running = (state_reg != S_IDLE) && (state_reg != S_FATAL);
  assign halted = halted_reg;
  assign fatal = fatal_reg;
  assign irq_record = write_ok;
  assign irq_halt = write_ok && (status_reg != ST_DONE);
  assign irq_fatal = write_fail;

endmodule
