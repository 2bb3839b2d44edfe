// Register block and command front end. An AXI4-Lite slave with one write and
// one read in flight decodes the register map and holds the control registers,
// sm_cmd_tables keeps the parameter sets, prime table and constant RAM, and
// sm_cmd_ring runs the command and completion rings. Every write, constant RAM
// included, is seen by reads taken in the cycle of its response handshake or
// later, and by no read taken before.
module sm_cmd #(
    parameter BUTTERFLIES = 16,
    parameter LOGN_MAX = 14,
    parameter L_MAX = 8,
    parameter AXI_DATA_W = 256,
    parameter AXI_ADDR_W = 40,
    // ID register, ID_MUL_ENGINE or ID_ROT_ENGINE of sm_defs.vh
    parameter [31:0] ID_VALUE = 32'h534D_0100
) (
    input clk,
    input rst_n,

    // register slave
    // byte lanes and the byte offset within a word are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  [15:0] s_axil_awaddr,
    input         s_axil_awvalid,
    output        s_axil_awready,
    input  [31:0] s_axil_wdata,
    input  [ 3:0] s_axil_wstrb,
    input         s_axil_wvalid,
    output        s_axil_wready,
    output [ 1:0] s_axil_bresp,
    output        s_axil_bvalid,
    input         s_axil_bready,
    input  [15:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input         s_axil_arvalid,
    output        s_axil_arready,
    output [31:0] s_axil_rdata,
    output [ 1:0] s_axil_rresp,
    output        s_axil_rvalid,
    input         s_axil_rready,
    output        irq,

    // descriptor fetch and record write through sm_dma
    output                  d_rd_valid,
    input                   d_rd_ready,
    output [AXI_ADDR_W-1:0] d_rd_addr,
    input                   d_rdata_valid,
    input  [         255:0] d_rdata,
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
    input  [           1:0] cpl_status,

    // parameter sets and workspace base
    input  [           2:0] set_sel,
    output [          31:0] set_cfg,
    output [          31:0] set_t,
    output [          31:0] set_bases,
    output [          31:0] set_consts,
    output [AXI_ADDR_W-1:0] ws_base,

    // prime table port A (sm_seq), data one cycle after the entry
    input  [ 4:0] tbla_entry,
    output [31:0] tbla_p,
    output [31:0] tbla_mu,
    output [31:0] tbla_psi,
    output [31:0] tbla_psi_inv,
    output [31:0] tbla_n_inv,
    output [31:0] tbla_p_inv,
    output [31:0] tbla_half_p,

    // prime table port B (sm_bconv), data one cycle after the entry
    input  [ 4:0] tblb_entry,
    output [31:0] tblb_p,
    output [31:0] tblb_mu,
    output [31:0] tblb_half_p,

    // constant RAM read port (sm_bconv), data two cycles after the request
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

  localparam AW = AXI_ADDR_W;
  localparam HI_W = AW - 32;
  localparam IDX_W = 12;
  localparam REG_AW = 14;

  localparam [31:0] DATA_BYTES = AXI_DATA_W / 8;
  localparam [31:0] BUILD_L_MAX = L_MAX;
  localparam [31:0] BUILD_LOGN_MAX = LOGN_MAX;
  localparam [31:0] BUILD_BUTTERFLIES = BUTTERFLIES;
  localparam [31:0] BUILD_VALUE = {
    8'd0, DATA_BYTES[7:0], BUILD_L_MAX[3:0], BUILD_LOGN_MAX[3:0], BUILD_BUTTERFLIES[7:0]
  };

  // register byte offsets
  localparam [7:0] REG_ID = 8'h00;
  localparam [7:0] REG_BUILD = 8'h04;
  localparam [7:0] REG_CTRL = 8'h08;
  localparam [7:0] REG_STATUS = 8'h0C;
  localparam [7:0] REG_IRQ_STATUS = 8'h10;
  localparam [7:0] REG_IRQ_ENABLE = 8'h14;
  localparam [7:0] REG_ERR_INFO = 8'h18;
  localparam [7:0] REG_ERR_ADDR_LO = 8'h20;
  localparam [7:0] REG_ERR_ADDR_HI = 8'h24;
  localparam [7:0] REG_CMD_BASE_LO = 8'h40;
  localparam [7:0] REG_CMD_BASE_HI = 8'h44;
  localparam [7:0] REG_CMD_LOG2SIZE = 8'h48;
  localparam [7:0] REG_CMD_TAIL = 8'h4C;
  localparam [7:0] REG_CMD_HEAD = 8'h50;
  localparam [7:0] REG_CPL_BASE_LO = 8'h60;
  localparam [7:0] REG_CPL_BASE_HI = 8'h64;
  localparam [7:0] REG_CPL_LOG2SIZE = 8'h68;
  localparam [7:0] REG_CPL_HEAD = 8'h6C;
  localparam [7:0] REG_CPL_TAIL = 8'h70;
  localparam [7:0] REG_WS_BASE_LO = 8'h80;
  localparam [7:0] REG_WS_BASE_HI = 8'h84;

  // CTRL and interrupt bits
  localparam CTRL_ENABLE = 0;
  localparam CTRL_RESUME = 1;
  localparam CTRL_FATAL_CLEAR = 2;
  localparam IRQ_W = 3;
  localparam IRQ_RECORD = 0;
  localparam IRQ_HALT = 1;
  localparam IRQ_FATAL = 2;

  // write channel states
  localparam [1:0] WR_IDLE = 2'd0;
  localparam [1:0] WR_DECODE = 2'd1;
  localparam [1:0] WR_RAM = 2'd2;
  localparam [1:0] WR_RESP = 2'd3;

  // read channel states
  localparam [2:0] RD_IDLE = 3'd0;
  localparam [2:0] RD_DECODE = 3'd1;
  localparam [2:0] RD_RAM = 3'd2;
  localparam [2:0] RD_RAM_DATA = 3'd3;
  localparam [2:0] RD_RESP = 3'd4;

  // ring state from the engine
  wire [IDX_W-1:0] cmd_head;
  wire [IDX_W-1:0] cpl_tail;
  wire             active;
  wire             running;
  wire             halted;
  wire             fatal;
  wire             irq_record;
  wire             irq_halt;
  wire             irq_fatal;

  // host access is refused while the engine owns the tables
  wire             locked = active && !halted;

  // address regions, word addresses
  localparam [7:0] PAGE_CSR = 8'h00;
  localparam [7:0] PAGE_SET = 8'h01;
  localparam [5:0] PAGE_PRIME = 6'h01;

  // write channel, AW and W are taken together so no address waits for its data
  reg  [       1:0] wr_state_reg;
  reg  [REG_AW-1:0] wr_addr_reg;
  reg  [      31:0] wr_data_reg;
  reg               wr_refused_reg;

  wire              aw_take = rst_n && s_axil_awvalid && s_axil_wvalid && (wr_state_reg == WR_IDLE);
  wire              wr_csr = wr_addr_reg[REG_AW-1:6] == PAGE_CSR;
  wire              wr_set = wr_addr_reg[REG_AW-1:6] == PAGE_SET;
  wire              wr_prime = wr_addr_reg[REG_AW-1:8] == PAGE_PRIME;
  wire              wr_ram = wr_addr_reg[REG_AW-1];
  wire              wr_table = wr_set || wr_prime || wr_ram;
  wire              host_ram_grant;
  wire              wr_ram_grant;
  wire              b_take = (wr_state_reg == WR_RESP) && s_axil_bready;
  wire              commit = b_take && !wr_refused_reg;
  wire [       7:0] wr_offset = {wr_addr_reg[5:0], 2'b00};
  wire              csr_commit = commit && wr_csr;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_state_reg   <= WR_IDLE;
      wr_refused_reg <= 1'b0;
    end else begin
      case (wr_state_reg)
        WR_IDLE: begin
          if (aw_take) begin
            wr_state_reg <= WR_DECODE;
          end
        end
        WR_DECODE: begin
          wr_refused_reg <= wr_table && locked;
          wr_state_reg   <= WR_RESP;
        end
        WR_RAM: begin
          if (wr_ram_grant) begin
            wr_state_reg <= WR_IDLE;
          end
        end
        default: begin
          if (commit && wr_ram) begin
            wr_state_reg <= WR_RAM;
          end else if (s_axil_bready) begin
            wr_state_reg <= WR_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      wr_addr_reg <= s_axil_awaddr[15:2];
      wr_data_reg <= s_axil_wdata;
    end
  end

  assign s_axil_awready = aw_take;
  assign s_axil_wready  = aw_take;
  assign s_axil_bvalid  = rst_n && (wr_state_reg == WR_RESP);
  assign s_axil_bresp   = wr_refused_reg ? RESP_SLVERR : RESP_OKAY;

  // control registers
  reg                 enable_reg;
  reg     [IRQ_W-1:0] irq_status_reg;
  reg     [IRQ_W-1:0] irq_enable_reg;
  reg     [      3:0] cmd_log2size_reg;
  reg     [      3:0] cpl_log2size_reg;
  reg     [IDX_W-1:0] cmd_tail_reg;
  reg     [IDX_W-1:0] cpl_head_reg;
  reg     [     31:0] cmd_base_lo_reg;
  reg     [ HI_W-1:0] cmd_base_hi_reg;
  reg     [     31:0] cpl_base_lo_reg;
  reg     [ HI_W-1:0] cpl_base_hi_reg;
  reg     [     31:0] ws_base_lo_reg;
  reg     [ HI_W-1:0] ws_base_hi_reg;
  reg     [      1:0] err_resp_reg;
  reg                 err_write_reg;
  reg                 err_valid_reg;
  reg     [   AW-1:0] err_addr_reg;

  // index masks of both rings and of a written size, log2 sizes above 12 act as 12
  reg     [IDX_W-1:0] cmd_mask;
  reg     [IDX_W-1:0] cpl_mask;
  reg     [IDX_W-1:0] size_mask;
  integer             b;

  always @(*) begin
    for (b = 0; b < IDX_W; b = b + 1) begin
      cmd_mask[b]  = cmd_log2size_reg > b[3:0];
      cpl_mask[b]  = cpl_log2size_reg > b[3:0];
      size_mask[b] = wr_data_reg[3:0] > b[3:0];
    end
  end

  // Every index holds only the bits of its ring's size. A LOG2SIZE write
  // clears the bits at and above the new size in both indices of its ring, so
  // sm_cmd_ring masks its index in every cycle with the mask of the next one.
  wire             cmd_resize = csr_commit && (wr_offset == REG_CMD_LOG2SIZE);
  wire             cpl_resize = csr_commit && (wr_offset == REG_CPL_LOG2SIZE);
  wire [IDX_W-1:0] cmd_mask_next = cmd_resize ? size_mask : cmd_mask;
  wire [IDX_W-1:0] cpl_mask_next = cpl_resize ? size_mask : cpl_mask;

  reg  [IRQ_W-1:0] irq_set;

  always @(*) begin
    irq_set             = {IRQ_W{1'b0}};
    irq_set[IRQ_RECORD] = irq_record;
    irq_set[IRQ_HALT]   = irq_halt;
    irq_set[IRQ_FATAL]  = irq_fatal;
  end

  wire [IRQ_W-1:0] irq_clear = (csr_commit && (wr_offset == REG_IRQ_STATUS)) ?
                               wr_data_reg[IRQ_W-1:0] : {IRQ_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= 1'b0;
      irq_status_reg   <= {IRQ_W{1'b0}};
      irq_enable_reg   <= {IRQ_W{1'b0}};
      cmd_log2size_reg <= 4'd0;
      cpl_log2size_reg <= 4'd0;
      cmd_tail_reg     <= {IDX_W{1'b0}};
      cpl_head_reg     <= {IDX_W{1'b0}};
      cmd_base_lo_reg  <= 32'd0;
      cmd_base_hi_reg  <= {HI_W{1'b0}};
      cpl_base_lo_reg  <= 32'd0;
      cpl_base_hi_reg  <= {HI_W{1'b0}};
      ws_base_lo_reg   <= 32'd0;
      ws_base_hi_reg   <= {HI_W{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;

      if (csr_commit) begin
        case (wr_offset)
          REG_CTRL:         enable_reg <= wr_data_reg[CTRL_ENABLE];
          REG_IRQ_ENABLE:   irq_enable_reg <= wr_data_reg[IRQ_W-1:0];
          REG_CMD_BASE_LO:  cmd_base_lo_reg <= wr_data_reg;
          REG_CMD_BASE_HI:  cmd_base_hi_reg <= wr_data_reg[HI_W-1:0];
          REG_CMD_LOG2SIZE: cmd_log2size_reg <= wr_data_reg[3:0];
          REG_CMD_TAIL:     cmd_tail_reg <= wr_data_reg[IDX_W-1:0] & cmd_mask;
          REG_CPL_BASE_LO:  cpl_base_lo_reg <= wr_data_reg;
          REG_CPL_BASE_HI:  cpl_base_hi_reg <= wr_data_reg[HI_W-1:0];
          REG_CPL_LOG2SIZE: cpl_log2size_reg <= wr_data_reg[3:0];
          REG_CPL_HEAD:     cpl_head_reg <= wr_data_reg[IDX_W-1:0] & cpl_mask;
          REG_WS_BASE_LO:   ws_base_lo_reg <= wr_data_reg;
          REG_WS_BASE_HI:   ws_base_hi_reg <= wr_data_reg[HI_W-1:0];
          default:          ;
        endcase
      end

      // a new ring size clears the index bits at and above it
      if (cmd_resize) begin
        cmd_tail_reg <= cmd_tail_reg & size_mask;
      end
      if (cpl_resize) begin
        cpl_head_reg <= cpl_head_reg & size_mask;
      end
    end
  end

  wire resume = csr_commit && (wr_offset == REG_CTRL) && wr_data_reg[CTRL_RESUME];
  wire fatal_clear = csr_commit && (wr_offset == REG_CTRL) && wr_data_reg[CTRL_FATAL_CLEAR];

  // Error capture follows sm_dma, which holds the first error since its clear.
  // We clear our copy with it at every descriptor fetch, so ERR_INFO never
  // shows the error of an older command.
  always @(posedge clk) begin
    if (!rst_n || dma_err_clear) begin
      err_valid_reg <= 1'b0;
      err_write_reg <= 1'b0;
      err_resp_reg  <= 2'd0;
      err_addr_reg  <= {AW{1'b0}};
    end else if (dma_err_valid) begin
      err_valid_reg <= 1'b1;
      err_write_reg <= dma_err_write;
      err_resp_reg  <= dma_err_resp;
      err_addr_reg  <= dma_err_addr;
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // read channel
  reg  [       2:0] rd_state_reg;
  reg  [REG_AW-1:0] rd_addr_reg;
  reg  [      31:0] rd_data_reg;
  reg               rd_slverr_reg;
  reg  [      31:0] csr_rdata;
  wire [      31:0] host_set_rdata;
  wire [      31:0] host_prime_rdata;
  wire [      31:0] host_ram_rdata;
  wire              rd_ram_grant;

  wire              ar_take = rst_n && s_axil_arvalid && (rd_state_reg == RD_IDLE);
  wire              rd_csr = rd_addr_reg[REG_AW-1:6] == PAGE_CSR;
  wire              rd_set = rd_addr_reg[REG_AW-1:6] == PAGE_SET;
  wire              rd_prime = rd_addr_reg[REG_AW-1:8] == PAGE_PRIME;
  wire              rd_ram = rd_addr_reg[REG_AW-1];
  wire [       7:0] rd_offset = {rd_addr_reg[5:0], 2'b00};

  // Upper address words are assigned by slice, because padding by replication
  // would be an empty replication at AXI_ADDR_W = 64.
  always @(*) begin
    csr_rdata = 32'd0;
    case (rd_offset)
      REG_ID:           csr_rdata = ID_VALUE;
      REG_BUILD:        csr_rdata = BUILD_VALUE;
      REG_CTRL:         csr_rdata = {31'd0, enable_reg};
      REG_STATUS:       csr_rdata = {28'd0, fatal, halted, running, active};
      REG_IRQ_STATUS:   csr_rdata = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      REG_IRQ_ENABLE:   csr_rdata = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      REG_ERR_INFO:     csr_rdata = {23'd0, err_valid_reg, 3'd0, err_write_reg, 2'd0, err_resp_reg};
      REG_ERR_ADDR_LO:  csr_rdata = err_addr_reg[31:0];
      REG_ERR_ADDR_HI:  csr_rdata[HI_W-1:0] = err_addr_reg[AW-1:32];
      REG_CMD_BASE_LO:  csr_rdata = cmd_base_lo_reg;
      REG_CMD_BASE_HI:  csr_rdata[HI_W-1:0] = cmd_base_hi_reg;
      REG_CMD_LOG2SIZE: csr_rdata = {28'd0, cmd_log2size_reg};
      REG_CMD_TAIL:     csr_rdata = {{(32 - IDX_W) {1'b0}}, cmd_tail_reg};
      REG_CMD_HEAD:     csr_rdata = {{(32 - IDX_W) {1'b0}}, cmd_head};
      REG_CPL_BASE_LO:  csr_rdata = cpl_base_lo_reg;
      REG_CPL_BASE_HI:  csr_rdata[HI_W-1:0] = cpl_base_hi_reg;
      REG_CPL_LOG2SIZE: csr_rdata = {28'd0, cpl_log2size_reg};
      REG_CPL_HEAD:     csr_rdata = {{(32 - IDX_W) {1'b0}}, cpl_head_reg};
      REG_CPL_TAIL:     csr_rdata = {{(32 - IDX_W) {1'b0}}, cpl_tail};
      REG_WS_BASE_LO:   csr_rdata = ws_base_lo_reg;
      REG_WS_BASE_HI:   csr_rdata[HI_W-1:0] = ws_base_hi_reg;
      default:          ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_state_reg <= RD_IDLE;
    end else begin
      case (rd_state_reg)
        RD_IDLE: begin
          if (ar_take) begin
            rd_state_reg <= RD_DECODE;
          end
        end
        RD_DECODE: begin
          if (rd_ram && !locked) begin
            rd_state_reg <= RD_RAM;
          end else if (rd_prime) begin
            rd_state_reg <= RD_RAM_DATA;
          end else begin
            rd_state_reg <= RD_RESP;
          end
        end
        RD_RAM: begin
          if (rd_ram_grant) begin
            rd_state_reg <= RD_RAM_DATA;
          end
        end
        RD_RAM_DATA: rd_state_reg <= RD_RESP;
        default: begin
          if (s_axil_rready) begin
            rd_state_reg <= RD_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      rd_addr_reg <= s_axil_araddr[15:2];
    end
    if (rd_state_reg == RD_DECODE) begin
      rd_slverr_reg <= rd_ram && locked;
      if (rd_csr) begin
        rd_data_reg <= csr_rdata;
      end else if (rd_set) begin
        rd_data_reg <= host_set_rdata;
      end else begin
        rd_data_reg <= 32'd0;
      end
    end
    if (rd_state_reg == RD_RAM_DATA) begin
      rd_data_reg <= rd_prime ? host_prime_rdata : host_ram_rdata;
    end
  end

  assign s_axil_arready = ar_take;
  assign s_axil_rvalid  = rst_n && (rd_state_reg == RD_RESP);
  assign s_axil_rdata   = rd_data_reg;
  assign s_axil_rresp   = rd_slverr_reg ? RESP_SLVERR : RESP_OKAY;

  // A constant RAM write is done after its response, so a read taken in the
  // cycle of that response or later must go after it. Such a read still finds
  // the write waiting in its decode cycle and yields to it, and every other
  // read goes first, however long sm_bconv holds the port.
  reg  rd_yield_reg;
  wire wr_ram_wait = wr_state_reg == WR_RAM;
  wire rd_ram_wait = rd_state_reg == RD_RAM;
  wire wr_ram_first = wr_ram_wait && (!rd_ram_wait || rd_yield_reg);

  assign wr_ram_grant = host_ram_grant && wr_ram_first;
  assign rd_ram_grant = host_ram_grant && !wr_ram_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_yield_reg <= 1'b0;
    end else if (rd_state_reg == RD_DECODE) begin
      rd_yield_reg <= wr_ram_wait && !wr_ram_grant;
    end else if (wr_ram_grant) begin
      rd_yield_reg <= 1'b0;
    end
  end

  // tables and constant RAM
  wire        host_ram_req = wr_ram_wait || rd_ram_wait;
  wire        host_ram_we = wr_ram_first;
  wire [12:0] host_ram_addr = host_ram_we ? wr_addr_reg[CONST_AW-1:0] : rd_addr_reg[CONST_AW-1:0];
  wire        host_set_we = commit && wr_set;
  wire        host_prime_we = commit && wr_prime;

  sm_cmd_tables #(
      .BUTTERFLIES(BUTTERFLIES),
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_tables (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_set_we     (host_set_we),
      .host_prime_we   (host_prime_we),
      .host_wr_index   (wr_addr_reg[7:0]),
      .host_wdata      (wr_data_reg),
      .host_rd_index   (rd_addr_reg[7:0]),
      .host_set_rdata  (host_set_rdata),
      .host_prime_rdata(host_prime_rdata),
      .host_ram_req    (host_ram_req),
      .host_ram_we     (host_ram_we),
      .host_ram_addr   (host_ram_addr),
      .host_ram_wdata  (wr_data_reg),
      .host_ram_grant  (host_ram_grant),
      .host_ram_rdata  (host_ram_rdata),
      .set_sel         (set_sel),
      .set_cfg         (set_cfg),
      .set_t           (set_t),
      .set_bases       (set_bases),
      .set_consts      (set_consts),
      .tbla_entry      (tbla_entry),
      .tbla_p          (tbla_p),
      .tbla_mu         (tbla_mu),
      .tbla_psi        (tbla_psi),
      .tbla_psi_inv    (tbla_psi_inv),
      .tbla_n_inv      (tbla_n_inv),
      .tbla_p_inv      (tbla_p_inv),
      .tbla_half_p     (tbla_half_p),
      .tblb_entry      (tblb_entry),
      .tblb_p          (tblb_p),
      .tblb_mu         (tblb_mu),
      .tblb_half_p     (tblb_half_p),
      .crd_valid       (crd_valid),
      .crd_addr        (crd_addr),
      .crd_data        (crd_data)
  );

  // ring engine
  sm_cmd_ring #(
      .BUTTERFLIES(BUTTERFLIES),
      .LOGN_MAX   (LOGN_MAX),
      .L_MAX      (L_MAX),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable_reg),
      .resume       (resume),
      .fatal_clear  (fatal_clear),
      .cmd_base     ({cmd_base_hi_reg, cmd_base_lo_reg}),
      .cmd_mask     (cmd_mask),
      .cmd_mask_next(cmd_mask_next),
      .cmd_tail     (cmd_tail_reg),
      .cpl_base     ({cpl_base_hi_reg, cpl_base_lo_reg}),
      .cpl_mask     (cpl_mask),
      .cpl_mask_next(cpl_mask_next),
      .cpl_head     (cpl_head_reg),
      .cmd_head     (cmd_head),
      .cpl_tail     (cpl_tail),
      .active       (active),
      .running      (running),
      .halted       (halted),
      .fatal        (fatal),
      .irq_record   (irq_record),
      .irq_halt     (irq_halt),
      .irq_fatal    (irq_fatal),
      .d_rd_valid   (d_rd_valid),
      .d_rd_ready   (d_rd_ready),
      .d_rd_addr    (d_rd_addr),
      .d_rdata_valid(d_rdata_valid),
      .d_rdata      (d_rdata),
      .d_rd_done    (d_rd_done),
      .d_rd_err     (d_rd_err),
      .d_wr_valid   (d_wr_valid),
      .d_wr_ready   (d_wr_ready),
      .d_wr_addr    (d_wr_addr),
      .d_wr_data    (d_wr_data),
      .d_wr_done    (d_wr_done),
      .d_wr_err     (d_wr_err),
      .dma_err_clear(dma_err_clear),
      .dma_err_valid(dma_err_valid),
      .dma_err_addr (dma_err_addr),
      .dma_err_resp (dma_err_resp),
      .dma_err_write(dma_err_write),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd_opcode   (cmd_opcode),
      .cmd_set      (cmd_set),
      .cmd_addr_a   (cmd_addr_a),
      .cmd_addr_b   (cmd_addr_b),
      .cmd_addr_key (cmd_addr_key),
      .cmd_addr_out (cmd_addr_out),
      .cmd_galois   (cmd_galois),
      .cpl_valid    (cpl_valid),
      .cpl_ready    (cpl_ready),
      .cpl_status   (cpl_status)
  );

  assign ws_base = {ws_base_hi_reg, ws_base_lo_reg};

endmodule
