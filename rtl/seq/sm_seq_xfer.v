// Limb transfers on sm_dma port 0. The LOAD and STORE queue heads share the
// port, alternating when both wait, and the choice is held until the port
// takes it. The tag carries the slot, so a completion finds its slot and the
// workspace limb that a finished STORE makes ready.
module sm_seq_xfer #(
    parameter AXI_ADDR_W = 40,
    parameter SLOTS = 10,
    parameter LIMB_BITS = 8
) (
    input clk,
    input rst_n,
    input flush,
    input run,
    input track,

    // queue heads
    input                   ld_valid,
    output                  ld_take,
    input  [           3:0] ld_slot,
    input  [AXI_ADDR_W-1:0] ld_addr,
    input                   st_valid,
    output                  st_take,
    input  [           3:0] st_slot,
    input  [AXI_ADDR_W-1:0] st_addr,
    input                   st_ws,
    input  [ LIMB_BITS-1:0] st_limb,

    // sm_dma port 0
    output                  x_valid,
    input                   x_ready,
    output                  x_write,
    output [AXI_ADDR_W-1:0] x_addr,
    output [           3:0] x_slot,
    output [           7:0] x_tag,
    input                   x_rd_done,
    input  [           7:0] x_rd_done_tag,
    input                   x_wr_done,
    input  [           7:0] x_wr_done_tag,

    // completions per slot, and the limb a STORE completion makes ready
    output [    SLOTS-1:0] ld_back,
    output [    SLOTS-1:0] st_back,
    output                 ws_set,
    output [LIMB_BITS-1:0] ws_set_limb,
    output                 busy
);

  // port choice
  reg  x_lock_reg;
  reg  x_store_reg;
  reg  x_rr_reg;
  wire x_store = x_lock_reg ? x_store_reg : (st_valid && (!ld_valid || x_rr_reg));
  wire x_fire = x_valid && x_ready;

  assign x_valid = x_store ? st_valid : ld_valid;
  assign ld_take = x_ready && !x_store;
  assign st_take = x_ready && x_store;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      x_lock_reg  <= 1'b0;
      x_store_reg <= 1'b0;
      x_rr_reg    <= 1'b0;
    end else if (x_fire) begin
      x_lock_reg <= 1'b0;
      x_rr_reg   <= !x_store;
    end else if (x_valid) begin
      x_lock_reg  <= 1'b1;
      x_store_reg <= x_store;
    end
  end

  assign x_write = x_store;
  assign x_addr  = x_store ? st_addr : ld_addr;
  assign x_slot  = x_store ? st_slot : ld_slot;
  assign x_tag   = {x_store, 3'b000, x_slot};

  // completion tags carry the slot in their low bits, the rest is for the checker
  wire                    unused_tags = (|x_rd_done_tag[7:4]) || (|x_wr_done_tag[7:4]);

  // outstanding transfers per slot
  reg     [    SLOTS-1:0] ld_busy_reg;
  reg     [    SLOTS-1:0] st_busy_reg;
  reg     [    SLOTS-1:0] st_ws_reg;
  reg     [LIMB_BITS-1:0] st_limb_reg                                                  [0:SLOTS-1];

  wire    [          3:0] rd_done_slot = x_rd_done_tag[3:0];
  wire    [          3:0] wr_done_slot = x_wr_done_tag[3:0];
  wire                    ld_done = track && x_rd_done;
  wire                    st_done = track && x_wr_done;

  integer                 slot_j;
  reg                     st_set_ws;
  reg     [LIMB_BITS-1:0] st_set_limb;
  always @(*) begin
    st_set_ws   = 1'b0;
    st_set_limb = {LIMB_BITS{1'b0}};
    for (slot_j = 0; slot_j < SLOTS; slot_j = slot_j + 1) begin
      if (wr_done_slot == slot_j[3:0]) begin
        st_set_ws   = st_ws_reg[slot_j];
        st_set_limb = st_limb_reg[slot_j];
      end
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot
      localparam [3:0] SLOT = gs;
      wire issue_here = x_fire && (x_slot == SLOT);

      assign ld_back[gs] = ld_done && (rd_done_slot == SLOT);
      assign st_back[gs] = st_done && (wr_done_slot == SLOT);

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          ld_busy_reg[gs] <= 1'b0;
          st_busy_reg[gs] <= 1'b0;
        end else begin
          if (issue_here && !x_store) begin
            ld_busy_reg[gs] <= 1'b1;
          end else if (ld_back[gs]) begin
            ld_busy_reg[gs] <= 1'b0;
          end
          if (issue_here && x_store) begin
            st_busy_reg[gs] <= 1'b1;
          end else if (st_back[gs]) begin
            st_busy_reg[gs] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (issue_here && x_store) begin
          st_ws_reg[gs]   <= st_ws;
          st_limb_reg[gs] <= st_limb;
        end
      end
    end
  endgenerate

  assign ws_set      = st_done && st_set_ws;
  assign ws_set_limb = st_set_limb;
  assign busy        = (|ld_busy_reg) || (|st_busy_reg);

endmodule
