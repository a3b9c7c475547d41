// record pushes of a beat
localparam SLOTS = 6;

// symbol records
localparam SYMBOLS = 16;
localparam SYMBOL_W = 8;

// state fields, in the order of the state RAM words
localparam F_HIST = 0;
localparam F_FILL = F_HIST + 25;
localparam F_LAST_EPOCH = F_FILL + 5;
localparam F_LAST_VALID = F_LAST_EPOCH + 5;
localparam F_LAST_SLEWS = F_LAST_VALID + 1;
localparam F_D = F_LAST_SLEWS + 8;
localparam F_HALF = F_D + 5;
localparam F_POL = F_HALF + 1;
localparam F_DATA_POL = F_POL + 1;
localparam F_STATE = F_DATA_POL + 1;
localparam F_COUNT = F_STATE + 3;
localparam F_STEPS = F_COUNT + 5;
localparam F_REC_POL = F_STEPS + 3;
localparam F_ACC = F_REC_POL + 1;
localparam F_BEFORE = F_ACC + 32;
localparam F_REC_INDEX = F_BEFORE + 32;
localparam F_SYMS = F_REC_INDEX + 64;
localparam F_NUMBER = F_SYMS + SYMBOLS * SYMBOL_W;
localparam F_SYM_COUNT = F_NUMBER + 32;
localparam F_REC_EPOCH = F_SYM_COUNT + 5;
localparam F_REC_NUMBER = F_REC_EPOCH + 5;
localparam STATE_W = F_REC_NUMBER + 32;
