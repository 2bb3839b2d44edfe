// Ring registers and record status as the host sees them, for the ring model
// and its proof. Included inside module bodies.

// register offsets
localparam [15:0] REG_CTRL = 16'h0008;
localparam [15:0] REG_STATUS = 16'h000C;
localparam [15:0] REG_CMD_BASE_LO = 16'h0040;
localparam [15:0] REG_CMD_BASE_HI = 16'h0044;
localparam [15:0] REG_CMD_LOG2SIZE = 16'h0048;
localparam [15:0] REG_CMD_TAIL = 16'h004C;
localparam [15:0] REG_CMD_HEAD = 16'h0050;
localparam [15:0] REG_CPL_BASE_LO = 16'h0060;
localparam [15:0] REG_CPL_BASE_HI = 16'h0064;
localparam [15:0] REG_CPL_LOG2SIZE = 16'h0068;
localparam [15:0] REG_CPL_HEAD = 16'h006C;
localparam [15:0] REG_CPL_TAIL = 16'h0070;

// CTRL bits
localparam CTRL_ENABLE = 0;
localparam CTRL_RESUME = 1;
localparam CTRL_FATAL_CLEAR = 2;

// record status
localparam [1:0] ST_DONE = 2'd0;
localparam [1:0] ST_AXI_ERROR = 2'd1;
