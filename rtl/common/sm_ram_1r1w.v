// Two-port RAM wrapper, one write port and one read port on the same clock.
// Read data appears the cycle after the read and is only defined in that
// cycle. A read of the address being written in the same cycle returns
// undefined data on the macros, so clients must not issue one, and
// sm_ram_1r1w_chk asserts that none does.
// With SM_ASAP7_MACROS defined, synthesis builds the array from ASAP7
// fakeregfile macros, tiled in width and depth, with the macro kind of the
// smallest total area. Their write masks are tied to all ones.
module sm_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 32,
    parameter ADDR_W = 5
) (
    input clk,

    input              we,
    input [ADDR_W-1:0] waddr,
    input [ WIDTH-1:0] wdata,

    input                   re,
    input      [ADDR_W-1:0] raddr,
    output reg [ WIDTH-1:0] rdata
);

`ifdef SM_ASAP7_MACROS

  // macro catalogue
  localparam KINDS = 3;
  localparam K_32X46 = 0;
  localparam K_64X64 = 1;
  localparam K_128X64 = 2;

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        K_32X46: macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_depth_log2;
    input integer kind;
    begin
      case (kind)
        K_32X46: macro_depth_log2 = 5;
        K_64X64: macro_depth_log2 = 6;
        default: macro_depth_log2 = 7;
      endcase
    end
  endfunction

  // area in units of 0.001 um^2, from the macro libraries
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        K_32X46: macro_area = 82413;
        K_64X64: macro_area = 229324;
        default: macro_area = 275188;
      endcase
    end
  endfunction

  function integer tile_area;
    input integer kind;
    input integer width;
    input integer depth;
    integer cols;
    integer rows;
    begin
      cols = (width + macro_width(kind) - 1) / macro_width(kind);
      rows = (depth + (1 << macro_depth_log2(kind)) - 1) >> macro_depth_log2(kind);
      tile_area = cols * rows * macro_area(kind);
    end
  endfunction

  function integer best_kind;
    input integer width;
    input integer depth;
    integer kind;
    integer best;
    begin
      best = 0;
      for (kind = 1; kind < KINDS; kind = kind + 1) begin
        if (tile_area(kind, width, depth) < tile_area(best, width, depth)) begin
          best = kind;
        end
      end
      best_kind = best;
    end
  endfunction

  localparam KIND = best_kind(WIDTH, DEPTH);
  localparam MACRO_W = macro_width(KIND);
  localparam MACRO_AW = macro_depth_log2(KIND);
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROW_W = (ADDR_W > MACRO_AW) ? ADDR_W - MACRO_AW : 1;
  localparam ROWS = (ADDR_W > MACRO_AW) ? (DEPTH + (1 << MACRO_AW) - 1) >> MACRO_AW : 1;
  localparam PAD_W = COLS * MACRO_W;

  // address split and padded write data
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MACRO_AW+ADDR_W-1:0] waddr_ext = {{MACRO_AW{1'b0}}, waddr};
  wire [MACRO_AW+ADDR_W-1:0] raddr_ext = {{MACRO_AW{1'b0}}, raddr};
  wire [    PAD_W+WIDTH-1:0] wdata_ext = {{PAD_W{1'b0}}, wdata};
  wire [     ROWS*PAD_W-1:0] rdata_all;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       MACRO_AW-1:0] macro_waddr = waddr_ext[MACRO_AW-1:0];
  wire [       MACRO_AW-1:0] macro_raddr = raddr_ext[MACRO_AW-1:0];
  wire [          PAD_W-1:0] macro_wdata = wdata_ext[PAD_W-1:0];
  wire [          ROW_W-1:0] wr_row;
  wire [          ROW_W-1:0] rd_row;

  generate
    if (ADDR_W > MACRO_AW) begin : g_rows
      assign wr_row = waddr[ADDR_W-1:MACRO_AW];
      assign rd_row = raddr[ADDR_W-1:MACRO_AW];
    end else begin : g_one_row
      assign wr_row = {ROW_W{1'b0}};
      assign rd_row = {ROW_W{1'b0}};
    end
  endgenerate

  // the row of the last read selects the output
  reg [ROW_W-1:0] rd_row_reg;

  always @(posedge clk) begin
    if (re) begin
      rd_row_reg <= rd_row;
    end
  end

  always @(*) begin
    rdata = rdata_all[rd_row_reg*PAD_W+:WIDTH];
  end

  // macro tiles
  genvar r;
  genvar c;

  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire row_we = we && (wr_row == r);
      wire row_re = re && (rd_row == r);

      for (c = 0; c < COLS; c = c + 1) begin : g_col
        if (KIND == K_32X46) begin : g_m
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_all[r*PAD_W+c*MACRO_W+:MACRO_W])
          );
        end else if (KIND == K_64X64) begin : g_m
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_all[r*PAD_W+c*MACRO_W+:MACRO_W])
          );
        end else begin : g_m
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_all[r*PAD_W+c*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  endgenerate

`else

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (we) begin
      mem_reg[waddr] <= wdata;
    end
  end

  always @(posedge clk) begin
    if (re) begin
      rdata <= mem_reg[raddr];
    end
  end

`endif

endmodule
