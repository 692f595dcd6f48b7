// JTAG definitions shared by the TAP core and every block's register map: IR width, the IR codes
// the core decodes itself, and the result field of every private register.
// Included inside a module body.

/* verilator lint_off UNUSEDPARAM */
localparam integer IR_W = 5;
localparam integer RESULT_W = 2;
localparam integer IDCODE_LEN = 32;

localparam [IR_W-1:0] IR_IDCODE = 5'h01;
localparam [IR_W-1:0] IR_BYPASS = 5'h1F;  // and every code the block's map does not claim
localparam [IR_W-1:0] IR_CAPTURE = 5'b00001;  // loaded in Capture-IR

localparam [RESULT_W-1:0] RES_OK = 2'd0;
localparam [RESULT_W-1:0] RES_DROPPED_BUSY = 2'd1;
localparam [RESULT_W-1:0] RES_DROPPED_SHORT = 2'd2;
/* verilator lint_on UNUSEDPARAM */
