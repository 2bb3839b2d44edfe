// Shared widths, encodings and the scratchpad mapping.
// Included inside module bodies. The including module must declare
// LOGN_MAX, L_MAX, BUTTERFLIES and AXI_ADDR_W.

// data words
localparam COEF_W = 32;
localparam WORD_COEFS = 8;
localparam WORD_W = COEF_W * WORD_COEFS;

// scratchpad
localparam SLOTS = 16;
localparam SLOT_W = 4;
localparam GROUPS = 8;
localparam GROUP_BANKS = 4;
localparam BANKS = GROUPS * GROUP_BANKS;
localparam WIDX_W = LOGN_MAX - 3;
localparam SLOT_WORDS = 1 << WIDX_W;
localparam BANK_DEPTH = 2 * SLOT_WORDS / GROUP_BANKS;
localparam BANK_AW = WIDX_W - 1;
localparam SPAD_PORTS = 8;
localparam SPAD_RD_LAT = 3;
localparam NTT_LANES = BUTTERFLIES / 4;
localparam NTT_GROUP = 7;

// scratchpad client ports
localparam PORT_DMA_IN = 0;
localparam PORT_DMA_OUT = 1;
localparam PORT_MAC0 = 2;
localparam PORT_MAC1 = 3;
localparam PORT_MAC2 = 4;
localparam PORT_MAC3 = 5;
localparam PORT_COL_IN = 6;
localparam PORT_COL_OUT = 7;
localparam PORT_AUTO = 8;

// slot use
localparam DATA_SLOTS = 10;
localparam SLOT_TILE_IN0 = 10;
localparam SLOT_TILE_IN1 = 11;
localparam SLOT_TILE_OUT0 = 12;
localparam SLOT_TILE_OUT1 = 13;
localparam TILES = 32;

// DMA transfers
localparam XLEN_W = WIDX_W + 1;
localparam XTAG_W = 8;
localparam XPORTS = 2;
localparam XPORT_SEQ = 0;
localparam XPORT_COL = 1;

// tables
localparam ENTRY_W = 5;
localparam ENTRIES = 32;
localparam PSETS = 8;
localparam PSET_W = 3;
localparam CONST_AW = 13;
localparam CONST_DEPTH = 1 << CONST_AW;
localparam CONST_RD_LAT = 2;
localparam TBL_RD_LAT = 1;
localparam LOGN_MIN = 12;
localparam LOGN_FW = 5;
localparam K_MAX = L_MAX + 2;
localparam CNT_W = 4;
localparam T_W = 18;
localparam T_MAX = (1 << 17) + 1;

// identifiers of the two engines
localparam [31:0] ID_MUL_ENGINE = 32'h534D_0100;
localparam [31:0] ID_ROT_ENGINE = 32'h5352_0100;

// opcodes and completion status
localparam OP_W = 8;
localparam OP_MUL = 8'd1;
localparam OP_MUL_RELIN = 8'd2;
localparam OP_ROTATE = 8'd3;
localparam OP_CONJ = 8'd4;
localparam OP_GALOIS = 8'd5;
localparam GALOIS_W = 32;
localparam STATUS_W = 2;
localparam ST_DONE = 2'd0;
localparam ST_AXI_ERROR = 2'd1;
localparam ST_BAD_PARAM = 2'd2;

// AXI responses
localparam RESP_OKAY = 2'b00;
localparam RESP_SLVERR = 2'b10;
localparam RESP_DECERR = 2'b11;

// MAC pass operations
localparam MAC_OP_W = 2;
localparam MAC_TENSOR = 2'd0;
localparam MAC_KEYIP = 2'd1;
localparam MAC_FINISH = 2'd2;
localparam MAC_SLOTS = 8;
localparam KEY_CHUNK = 2;

// column pass kinds, also the directory word index below 4
localparam COL_KIND_W = 3;
localparam COL_LIFT = 3'd0;
localparam COL_SCALE_A = 3'd1;
localparam COL_SCALE_B = 3'd2;
localparam COL_PCONV = 3'd3;
localparam COL_MODUP = 3'd4;
localparam DIGIT_W = 3;

// constant block layout
localparam BLK_IN_ENTRIES = 1;
localparam BLK_OUT_ENTRIES = 5;
localparam BLK_INPUTS = 16;
localparam BLK_IN_WORDS = 4;
localparam CONV_IN_MAX = 16;
localparam CONV_OUT_MAX = 17;

// bank within a group: XOR of the 2-bit digits of the word index
function [1:0] spad_bank;
  input [WIDX_W-1:0] word;
  reg [WIDX_W+1:0] rest;
  integer d;
  begin
    spad_bank = 2'b00;
    rest = {2'b00, word};
    for (d = 0; d < WIDX_W; d = d + 2) begin
      spad_bank = spad_bank ^ rest[1:0];
      rest = rest >> 2;
    end
  end
endfunction

// bank row: the slot's half selects the upper or lower half of the bank
function [BANK_AW-1:0] spad_row;
  input half;
  input [WIDX_W-1:0] word;
  begin
    spad_row = {half, word[WIDX_W-1:2]};
  end
endfunction
