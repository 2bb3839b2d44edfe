// Register file, destinations and program slots of the NTT seed engine.
// Included inside module bodies after sm_defs.vh.

// register file
localparam REG_W = 5;
localparam REGS = 23;
localparam [REG_W-1:0] R_SQ2 = 5'd14;
localparam [REG_W-1:0] R_SQ3 = 5'd15;
localparam [REG_W-1:0] R_SQ4 = 5'd16;
localparam [REG_W-1:0] R_SQ8 = 5'd17;
localparam [REG_W-1:0] R_SQ16 = 5'd18;
localparam [REG_W-1:0] R_LANE1 = 5'd19;
localparam [REG_W-1:0] R_LANE2 = 5'd20;
localparam [REG_W-1:0] R_LANE3 = 5'd21;
localparam [REG_W-1:0] R_OMEGA3 = 5'd22;
localparam [REG_W-1:0] R_ROOT = 5'd29;
localparam [REG_W-1:0] R_NINV = 5'd30;
localparam [REG_W-1:0] R_ONE = 5'd31;

// destinations above the register file
localparam DST_W = 6;
localparam [DST_W-1:0] D_BASE = 6'd32;
localparam [DST_W-1:0] D_STEP_ODD = 6'd48;
localparam [DST_W-1:0] D_STEP_HIGH = 6'd49;
localparam [DST_W-1:0] D_FACTOR = 6'd50;
localparam [DST_W-1:0] D_CONST = 6'd51;
localparam [DST_W-1:0] D_SCALE = 6'd52;

// stage program slots
localparam PC_W = 5;
// the constant-twiddle stages need the first two slots only
localparam [PC_W-1:0] OP_CONST = 5'd0;
localparam [PC_W-1:0] OP_SCALE = 5'd1;
localparam [PC_W-1:0] OP_SQ2 = 5'd2;
localparam [PC_W-1:0] OP_LANE1 = 5'd3;
localparam [PC_W-1:0] OP_OMEGA3 = 5'd4;
localparam [PC_W-1:0] OP_SQ4 = 5'd5;
localparam [PC_W-1:0] OP_SQ3 = 5'd6;
localparam [PC_W-1:0] OP_LANE2 = 5'd7;
localparam [PC_W-1:0] OP_SQ8 = 5'd8;
localparam [PC_W-1:0] OP_LANE3 = 5'd9;
localparam [PC_W-1:0] OP_SQ16 = 5'd10;
localparam [PC_W-1:0] OP_STEP_ODD = 5'd11;
localparam [PC_W-1:0] OP_STEP_HIGH = 5'd12;
localparam [PC_W-1:0] OP_FACTOR = 5'd13;
localparam [PC_W-1:0] OP_BASE = 5'd14;
localparam [PC_W-1:0] UNITS = BUTTERFLIES[PC_W-1:0];
localparam [PC_W-1:0] OP_END = OP_BASE + UNITS;
