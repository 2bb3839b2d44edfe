// Single-port RAM wrapper. Read data appears the cycle after the access.
// The behavioural array stands in for the platform macro in simulation;
// contents are undefined after reset.
// With SM_ASAP7_MACROS defined, synthesis builds the array from ASAP7 fakeram
// macros, tiled in width and depth, with the macro kind that needs the fewest
// tiles. Read data is then defined after a read and while the RAM stays idle,
// but not after a write, which no client samples.
module sm_ram_sp #(
    parameter WIDTH  = 256,
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10
) (
    input                   clk,
    input                   en,
    input                   we,
    input      [ADDR_W-1:0] addr,
    input      [ WIDTH-1:0] wdata,
    output reg [ WIDTH-1:0] rdata
);

`ifdef SM_ASAP7_MACROS

  // macro catalogue
  localparam KINDS = 6;
  localparam K_256X256 = 0;
  localparam K_64X256 = 1;
  localparam K_256X128 = 2;
  localparam K_256X64 = 3;
  localparam K_256X32 = 4;
  localparam K_2048X39 = 5;

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        K_256X256: macro_width = 256;
        K_64X256:  macro_width = 256;
        K_256X128: macro_width = 128;
        K_256X64:  macro_width = 64;
        K_256X32:  macro_width = 32;
        default:   macro_width = 39;
      endcase
    end
  endfunction

  function integer macro_depth_log2;
    input integer kind;
    begin
      case (kind)
        K_64X256:  macro_depth_log2 = 6;
        K_2048X39: macro_depth_log2 = 11;
        default:   macro_depth_log2 = 8;
      endcase
    end
  endfunction

  // area in um^2, from the macro libraries
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        K_256X256: macro_area = 2752;
        K_64X256:  macro_area = 1518;
        K_256X128: macro_area = 1376;
        K_256X64:  macro_area = 688;
        K_256X32:  macro_area = 344;
        default:   macro_area = 3354;
      endcase
    end
  endfunction

  function integer tile_count;
    input integer kind;
    input integer width;
    input integer depth;
    integer cols;
    integer rows;
    begin
      cols = (width + macro_width(kind) - 1) / macro_width(kind);
      rows = (depth + (1 << macro_depth_log2(kind)) - 1) >> macro_depth_log2(kind);
      tile_count = cols * rows;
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
        if (tile_count(
                kind, width, depth
            ) < tile_count(
                best, width, depth
            ) || (tile_count(
                kind, width, depth
            ) == tile_count(
                best, width, depth
            ) && macro_area(
                kind
            ) < macro_area(
                best
            ))) begin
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
  wire [MACRO_AW+ADDR_W-1:0] addr_ext = {{MACRO_AW{1'b0}}, addr};
  wire [    PAD_W+WIDTH-1:0] wdata_ext = {{PAD_W{1'b0}}, wdata};
  wire [     ROWS*PAD_W-1:0] rdata_all;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       MACRO_AW-1:0] macro_addr = addr_ext[MACRO_AW-1:0];
  wire [          PAD_W-1:0] macro_wdata = wdata_ext[PAD_W-1:0];
  wire [          ROW_W-1:0] row;

  generate
    if (ADDR_W > MACRO_AW) begin : g_rows
      assign row = addr[ADDR_W-1:MACRO_AW];
    end else begin : g_one_row
      assign row = {ROW_W{1'b0}};
    end
  endgenerate

  // the row of the last read selects the output
  reg [ROW_W-1:0] rd_row_reg;

  always @(posedge clk) begin
    if (en && !we) begin
      rd_row_reg <= row;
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
      wire row_ce = en && (row == r);

      for (c = 0; c < COLS; c = c + 1) begin : g_col
        if (KIND == K_256X256) begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (rdata_all[r*PAD_W+c*MACRO_W+:MACRO_W])
          );
        end else if (KIND == K_64X256) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (rdata_all[r*PAD_W+c*MACRO_W+:MACRO_W])
          );
        end else if (KIND == K_256X128) begin : g_m
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (rdata_all[r*PAD_W+c*MACRO_W+:MACRO_W])
          );
        end else if (KIND == K_256X64) begin : g_m
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (rdata_all[r*PAD_W+c*MACRO_W+:MACRO_W])
          );
        end else if (KIND == K_256X32) begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (rdata_all[r*PAD_W+c*MACRO_W+:MACRO_W])
          );
        end else begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (rdata_all[r*PAD_W+c*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  endgenerate

`else

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata <= mem_reg[addr];
      end
    end
  end

`endif

endmodule
