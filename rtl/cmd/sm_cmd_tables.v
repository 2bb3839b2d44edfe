// Parameter sets, prime table and constant RAM with their engine read ports.
// The sets are flops that the host reads combinationally. The prime table is
// kept in register files, one copy per reader, and the host copy returns the
// word at the read index one cycle later. The constant RAM has one port shared
// between the crd read port, which always wins, and host accesses, which wait
// for a free cycle.
module sm_cmd_tables #(
    parameter BUTTERFLIES = 16,
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    // declared for the shared definitions only
    /* verilator lint_off UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
    /* verilator lint_on UNUSEDPARAM */
) (
    input clk,
    input rst_n,

    // host register access, word index within the region
    input         host_set_we,
    input         host_prime_we,
    input  [ 7:0] host_wr_index,
    input  [31:0] host_wdata,
    input  [ 7:0] host_rd_index,
    output [31:0] host_set_rdata,
    output [31:0] host_prime_rdata,

    // host constant RAM access
    input         host_ram_req,
    input         host_ram_we,
    input  [12:0] host_ram_addr,
    input  [31:0] host_ram_wdata,
    output        host_ram_grant,
    output [31:0] host_ram_rdata,

    // parameter set view
    input  [ 2:0] set_sel,
    output [31:0] set_cfg,
    output [31:0] set_t,
    output [31:0] set_bases,
    output [31:0] set_consts,

    // prime table port A
    input  [ 4:0] tbla_entry,
    output [31:0] tbla_p,
    output [31:0] tbla_mu,
    output [31:0] tbla_psi,
    output [31:0] tbla_psi_inv,
    output [31:0] tbla_n_inv,
    output [31:0] tbla_p_inv,
    output [31:0] tbla_half_p,

    // prime table port B
    input  [ 4:0] tblb_entry,
    output [31:0] tblb_p,
    output [31:0] tblb_mu,
    output [31:0] tblb_half_p,

    // constant RAM read port
    input         crd_valid,
    input  [12:0] crd_addr,
    output [31:0] crd_data
);

  // The shared definitions carry constants and helpers this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sm_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // set register words
  localparam SET_WORD_CFG = 3'd0;
  localparam SET_WORD_T = 3'd1;
  localparam SET_WORD_BASES = 3'd2;
  localparam SET_WORD_CONSTS = 3'd3;

  // implemented field bits
  localparam [31:0] CFG_MASK = 32'h800F_FF1F;
  localparam [31:0] T_MASK = 32'h0003_FFFF;
  localparam [31:0] BASES_MASK = 32'h001F_1F1F;
  localparam [31:0] CONSTS_MASK = 32'h0000_1FFF;

  // prime entry words
  localparam PRIME_WORD_P = 3'd0;
  localparam PRIME_WORD_MU = 3'd1;
  localparam PRIME_WORD_PSI = 3'd2;
  localparam PRIME_WORD_PSI_INV = 3'd3;
  localparam PRIME_WORD_N_INV = 3'd4;
  localparam PRIME_WORD_P_INV = 3'd5;
  localparam PRIME_WORD_HALF_P = 3'd6;
  localparam PRIME_WORD_RESERVED = 3'd7;

  integer              s;

  // parameter sets
  reg     [      31:0] set_cfg_reg                       [0:PSETS-1];
  reg     [      31:0] set_t_reg                         [0:PSETS-1];
  reg     [      31:0] set_bases_reg                     [0:PSETS-1];
  reg     [      31:0] set_consts_reg                    [0:PSETS-1];

  wire    [PSET_W-1:0] set_wr_index = host_wr_index[5:3];
  wire    [       2:0] set_wr_word = host_wr_index[2:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < PSETS; s = s + 1) begin
        set_cfg_reg[s]    <= 32'd0;
        set_t_reg[s]      <= 32'd0;
        set_bases_reg[s]  <= 32'd0;
        set_consts_reg[s] <= 32'd0;
      end
    end else if (host_set_we) begin
      case (set_wr_word)
        SET_WORD_CFG:    set_cfg_reg[set_wr_index] <= host_wdata & CFG_MASK;
        SET_WORD_T:      set_t_reg[set_wr_index] <= host_wdata & T_MASK;
        SET_WORD_BASES:  set_bases_reg[set_wr_index] <= host_wdata & BASES_MASK;
        SET_WORD_CONSTS: set_consts_reg[set_wr_index] <= host_wdata & CONSTS_MASK;
        default:         ;
      endcase
    end
  end

  assign set_cfg    = set_cfg_reg[set_sel];
  assign set_t      = set_t_reg[set_sel];
  assign set_bases  = set_bases_reg[set_sel];
  assign set_consts = set_consts_reg[set_sel];

  // host set read
  wire [PSET_W-1:0] set_rd_index = host_rd_index[5:3];
  reg  [      31:0] set_rd_word;

  always @(*) begin
    case (host_rd_index[2:0])
      SET_WORD_CFG:    set_rd_word = set_cfg_reg[set_rd_index];
      SET_WORD_T:      set_rd_word = set_t_reg[set_rd_index];
      SET_WORD_BASES:  set_rd_word = set_bases_reg[set_rd_index];
      SET_WORD_CONSTS: set_rd_word = set_consts_reg[set_rd_index];
      default:         set_rd_word = 32'd0;
    endcase
  end

  assign host_set_rdata = set_rd_word;

  // prime table, one copy per reader
  localparam FIELDS = 7;
  localparam [FIELDS-1:0] FIELD_ONE = {{(FIELDS - 1) {1'b0}}, 1'b1};
  localparam HOST_AW = ENTRY_W + 3;

  // Host writes are registered and reach every copy one cycle after the
  // commit. No engine uses table data while the tables are unlocked, so only
  // host reads can see the delay, and they take the data from here.
  reg  [ FIELDS-1:0] prime_wr_field_reg;
  reg  [HOST_AW-1:0] prime_wr_index_reg;
  reg  [       31:0] prime_wr_data_reg;
  wire               prime_wr_valid = |prime_wr_field_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prime_wr_field_reg <= {FIELDS{1'b0}};
    end else if (host_prime_we) begin
      prime_wr_field_reg <= FIELD_ONE << host_wr_index[2:0];
    end else begin
      prime_wr_field_reg <= {FIELDS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (host_prime_we) begin
      prime_wr_index_reg <= host_wr_index;
      prime_wr_data_reg  <= host_wdata;
    end
  end

  // Port A and port B copies. A field drops its read in the cycle it is
  // written, because the macros return undefined data then.
  wire [FIELDS*32-1:0] tbla_fields;

  genvar f;

  generate
    for (f = 0; f < FIELDS; f = f + 1) begin : g_port_a
      sm_ram_1r1w #(
          .WIDTH (32),
          .DEPTH (ENTRIES),
          .ADDR_W(ENTRY_W)
      ) u_ram (
          .clk  (clk),
          .we   (prime_wr_field_reg[f]),
          .waddr(prime_wr_index_reg[HOST_AW-1:3]),
          .wdata(prime_wr_data_reg),
          .re   (!prime_wr_field_reg[f]),
          .raddr(tbla_entry),
          .rdata(tbla_fields[f*32+:32])
      );
    end
  endgenerate

  sm_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_port_b_p (
      .clk  (clk),
      .we   (prime_wr_field_reg[PRIME_WORD_P]),
      .waddr(prime_wr_index_reg[HOST_AW-1:3]),
      .wdata(prime_wr_data_reg),
      .re   (!prime_wr_field_reg[PRIME_WORD_P]),
      .raddr(tblb_entry),
      .rdata(tblb_p)
  );

  sm_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_port_b_mu (
      .clk  (clk),
      .we   (prime_wr_field_reg[PRIME_WORD_MU]),
      .waddr(prime_wr_index_reg[HOST_AW-1:3]),
      .wdata(prime_wr_data_reg),
      .re   (!prime_wr_field_reg[PRIME_WORD_MU]),
      .raddr(tblb_entry),
      .rdata(tblb_mu)
  );

  sm_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_port_b_half_p (
      .clk  (clk),
      .we   (prime_wr_field_reg[PRIME_WORD_HALF_P]),
      .waddr(prime_wr_index_reg[HOST_AW-1:3]),
      .wdata(prime_wr_data_reg),
      .re   (!prime_wr_field_reg[PRIME_WORD_HALF_P]),
      .raddr(tblb_entry),
      .rdata(tblb_half_p)
  );

  assign tbla_p       = tbla_fields[PRIME_WORD_P*32+:32];
  assign tbla_mu      = tbla_fields[PRIME_WORD_MU*32+:32];
  assign tbla_psi     = tbla_fields[PRIME_WORD_PSI*32+:32];
  assign tbla_psi_inv = tbla_fields[PRIME_WORD_PSI_INV*32+:32];
  assign tbla_n_inv   = tbla_fields[PRIME_WORD_N_INV*32+:32];
  assign tbla_p_inv   = tbla_fields[PRIME_WORD_P_INV*32+:32];
  assign tbla_half_p  = tbla_fields[PRIME_WORD_HALF_P*32+:32];

  // Host copy, read every cycle at the read index. A read that meets the
  // delayed write of its own word takes the write data instead, which is what
  // the RAM holds from the next cycle on.
  wire        host_rd_hit = prime_wr_valid && (prime_wr_index_reg == host_rd_index);
  wire [31:0] host_copy_rdata;
  reg         host_rd_hit_reg;
  reg         host_rd_reserved_reg;

  sm_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (1 << HOST_AW),
      .ADDR_W(HOST_AW)
  ) u_host_copy (
      .clk  (clk),
      .we   (prime_wr_valid),
      .waddr(prime_wr_index_reg),
      .wdata(prime_wr_data_reg),
      .re   (!host_rd_hit),
      .raddr(host_rd_index),
      .rdata(host_copy_rdata)
  );

  always @(posedge clk) begin
    host_rd_hit_reg      <= host_rd_hit;
    host_rd_reserved_reg <= host_rd_index[2:0] == PRIME_WORD_RESERVED;
  end

  assign host_prime_rdata = host_rd_reserved_reg ? 32'd0 :
                            host_rd_hit_reg ? prime_wr_data_reg : host_copy_rdata;

  // constant RAM, crd requests registered before the macro
  reg                crd_pend_reg;
  reg [CONST_AW-1:0] crd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      crd_pend_reg <= 1'b0;
    end else begin
      crd_pend_reg <= crd_valid;
    end
  end

  always @(posedge clk) begin
    if (crd_valid) begin
      crd_addr_reg <= crd_addr;
    end
  end

  wire                ram_en = crd_pend_reg || host_ram_req;
  wire                ram_we = !crd_pend_reg && host_ram_req && host_ram_we;
  wire [CONST_AW-1:0] ram_addr = crd_pend_reg ? crd_addr_reg : host_ram_addr;
  wire [        31:0] ram_rdata;

  sm_ram_sp #(
      .WIDTH (32),
      .DEPTH (CONST_DEPTH),
      .ADDR_W(CONST_AW)
  ) u_const_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(host_ram_wdata),
      .rdata(ram_rdata)
  );

  assign host_ram_grant = host_ram_req && !crd_pend_reg;
  assign host_ram_rdata = ram_rdata;
  assign crd_data       = ram_rdata;

endmodule
