// Micro-instruction encoding of the sm_seq program ROM.
// Included inside module bodies.

localparam PC_W = 7;
localparam UOP_W = 26;

// control
localparam CTL_W = 3;
localparam CTL_PASS = 3'd0;
localparam CTL_SKIP = 3'd1;
localparam CTL_LOOP = 3'd2;
localparam CTL_NEXT = 3'd3;
localparam CTL_END = 3'd4;

// conditions: predicate of a pass, or the branch test of a skip
localparam COND_W = 4;
localparam CD_TRUE = 4'd0;
localparam CD_FALSE = 4'd1;
localparam CD_MUL = 4'd2;
localparam CD_TLEAD = 4'd3;
localparam CD_LAG = 4'd4;
localparam CD_KLEAD = 4'd5;
localparam CD_LAGP = 4'd6;
localparam CD_LASTP = 4'd7;
localparam CD_NEXTK = 4'd8;
localparam CD_DNUM2 = 4'd9;
localparam CD_KLOAD = 4'd10;
localparam CD_KNTT = 4'd11;
localparam CD_DIGEND = 4'd12;

// pass templates
localparam TMPL_W = 5;
localparam T_LIFT = 5'd0;
localparam T_TLOAD = 5'd1;
localparam T_TNTT = 5'd2;
localparam T_TENSOR = 5'd3;
localparam T_TINTT = 5'd4;
localparam T_TSTORE = 5'd5;
localparam T_SCALEA = 5'd6;
localparam T_SCALEB = 5'd7;
localparam T_MODUP = 5'd8;
localparam T_KLOAD = 5'd9;
localparam T_KNTT = 5'd10;
localparam T_KEYIP = 5'd11;
localparam T_KLOADN = 5'd12;
localparam T_KINTT = 5'd13;
localparam T_KSTORE = 5'd14;
localparam T_PCONV = 5'd15;
localparam T_FLOAD = 5'd16;
localparam T_FINISH = 5'd17;
localparam T_FSTORE = 5'd18;
localparam T_ALOAD = 5'd19;
localparam T_AUTO = 5'd20;
localparam T_ASTORE = 5'd21;

// loop counters
localparam VAR_W = 2;
localparam V_INDEX = 2'd0;
localparam V_CHUNK = 2'd1;
localparam V_DIGIT = 2'd2;
localparam V_POLY = 2'd3;

// loop bounds
localparam BND_W = 3;
localparam B_TENSOR = 3'd0;
localparam B_KEY = 3'd1;
localparam B_DNUM = 3'd2;
localparam B_CHUNKS = 3'd3;
localparam B_NDIG = 3'd4;
localparam B_QL = 3'd5;

// field positions
localparam U_CTL = 0;
localparam U_COND = 3;
localparam U_TMPL = 7;
localparam U_ARG = 12;
localparam U_VAR = 14;
localparam U_BND = 16;
localparam U_TGT = 19;

// pass records from the expander to the queues
localparam UNIT_W = 3;
localparam UNIT_NTT = 3'd0;
localparam UNIT_MAC = 3'd1;
localparam UNIT_LOAD = 3'd2;
localparam UNIT_STORE = 3'd3;
localparam UNIT_COL = 3'd4;
localparam UNIT_AUTO = 3'd5;

// memory bases of a limb reference
localparam BASE_W = 3;
localparam BASE_A = 3'd0;
localparam BASE_B = 3'd1;
localparam BASE_KEY = 3'd2;
localparam BASE_OUT = 3'd3;
localparam BASE_WS = 3'd4;

localparam LIMB_W = 8;
localparam WS_LIMBS = 256;
localparam SB_W = 6;
