// Instructions, access register fields and codes of the JTAG port.

// INSTRUCTIONS
localparam integer MB_JTAG_IR_W       = 5;
localparam [4:0]   MB_JTAG_IR_CAPTURE = 5'b00001;
localparam [4:0]   MB_JTAG_INS_IDCODE = 5'h01;
localparam [4:0]   MB_JTAG_INS_ACCESS = 5'h11;
localparam [4:0]   MB_JTAG_INS_BYPASS = 5'h1F;  // also every unused opcode
localparam [31:0]  MB_JTAG_IDCODE_DEFAULT = 32'h14D42001;

// ACCESS REGISTER {CLEAR, DATA, ADDR, OP}
localparam integer MB_JTAG_DR_W      = 49;
localparam integer MB_JTAG_OP_LSB    = 0;
localparam integer MB_JTAG_OP_W      = 2;
localparam integer MB_JTAG_ADDR_LSB  = 2;
localparam integer MB_JTAG_ADDR_W    = 14;
localparam integer MB_JTAG_DATA_LSB  = 16;
localparam integer MB_JTAG_DATA_W    = 32;
localparam integer MB_JTAG_CLEAR_BIT = 48;

// OP CODES (shifted in)
localparam [1:0] MB_JTAG_OP_NOP   = 2'd0;
localparam [1:0] MB_JTAG_OP_READ  = 2'd1;
localparam [1:0] MB_JTAG_OP_WRITE = 2'd2;
localparam [1:0] MB_JTAG_OP_NOP3  = 2'd3;

// STATUS CODES (captured)
localparam [1:0] MB_JTAG_ST_OK     = 2'd0;
localparam [1:0] MB_JTAG_ST_FAILED = 2'd2;
localparam [1:0] MB_JTAG_ST_BUSY   = 2'd3;
