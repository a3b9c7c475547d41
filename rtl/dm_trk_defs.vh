// Included in the body of every loop-processor module, which uses only part of
// these names.
/* verilator lint_off UNUSEDPARAM */

// dump entry fields
localparam ENTRY_W = 619;
localparam E_FIRST = 384;
localparam E_LENGTH = 448;
localparam E_PHASE = 466;
localparam E_EPOCH = 510;
localparam E_SECOND = 515;
localparam E_JUMPS = 531;
localparam E_SLEWS = 539;
localparam E_CODE_RATE = 547;
localparam E_CARR_RATE = 579;
localparam E_FLAGS = 611;

// sums within the entry
localparam SUM_E = 64;
localparam SUM_P = 128;
localparam SUM_L = 192;
localparam SUM_DATA = 320;

// loop words of a channel
localparam CFG_W = 320;
localparam CTRL_DLL_ORDER = 0;
localparam CTRL_PLL_ORDER = 1;
localparam CTRL_COH = 2;
localparam CTRL_OVERRIDE = 4;
localparam CTRL_COAST = 5;
localparam CTRL_PLL_ONLY = 6;
localparam CTRL_AVG = 8;
localparam CTRL_FLL_THR = 16;
localparam CTRL_FLL_COUNT = 24;
localparam LOCK_CN0 = 0;
localparam LOCK_CODE_ON = 8;
localparam LOCK_CODE_OFF = 12;
localparam LOCK_PHASE = 16;
localparam LOCK_PHASE_ON = 24;
localparam LOCK_PHASE_OFF = 28;
localparam COEF_EXP = 16;

// code-lock states and carrier modes
localparam [1:0] CODE_PULL_IN = 2'd0;
localparam [1:0] CODE_LOCKED = 2'd1;
localparam [1:0] CODE_LOST = 2'd2;
localparam [1:0] MODE_FLL = 2'd0;
localparam [1:0] MODE_FLL_PLL = 2'd1;
localparam [1:0] MODE_PLL = 2'd2;

// pending lock events, sent from bit 0 up
localparam EV_PHASE_LOST = 0;
localparam EV_CODE_LOST = 1;
localparam EV_CODE_GAINED = 2;
localparam EV_PHASE_GAINED = 3;

// state ram, nine words per channel
localparam STATE_WORDS = 9;
localparam [3:0] WORD_FLAGS = 4'd8;
localparam FLAG_PHI_LAST = 0;
localparam FLAG_E_LAST = 16;
localparam FLAG_CODE_COUNT = 32;
localparam FLAG_PHASE_COUNT = 37;
localparam FLAG_FLL_COUNT = 42;
localparam FLAG_COH_COUNT = 47;
localparam FLAG_COH_LENGTH = 52;
localparam FLAG_PREV_VALID = 54;
localparam FLAG_PREV_WIPED = 55;
localparam FLAG_PROMPT_VALID = 56;
localparam FLAG_OVERRIDE = 57;
localparam FLAG_CODE_STATE = 58;
localparam FLAG_MODE = 60;
localparam FLAG_PHASE_LOCK = 62;

// unit latencies
localparam [4:0] LAT_MUL = 5'd3;
localparam [4:0] LAT_NORM = 5'd2;
localparam [4:0] LAT_CORDIC = 5'd17;

// sequencer steps
localparam [6:0] S_IDLE = 7'd0;
localparam [6:0] S_READ = 7'd1;
localparam [6:0] S_INIT = 7'd2;
localparam [6:0] S_INIT_CODE = 7'd3;
localparam [6:0] S_INIT_CODE2 = 7'd4;
localparam [6:0] S_STEP = 7'd5;
localparam [6:0] S_STEP2 = 7'd6;
localparam [6:0] S_WIPE = 7'd7;
localparam [6:0] S_COH = 7'd8;
localparam [6:0] S_NORM_A = 7'd9;
localparam [6:0] S_NORM_A2 = 7'd10;
localparam [6:0] S_NORM_B2 = 7'd12;
localparam [6:0] S_PLL = 7'd13;
localparam [6:0] S_PLL2 = 7'd14;
localparam [6:0] S_DLL = 7'd15;
localparam [6:0] S_DLL1 = 7'd16;
localparam [6:0] S_DLL2 = 7'd17;
localparam [6:0] S_DLL3 = 7'd18;
localparam [6:0] S_DLL4 = 7'd19;
localparam [6:0] S_DLL5 = 7'd20;
localparam [6:0] S_CN = 7'd21;
localparam [6:0] S_CN1 = 7'd22;
localparam [6:0] S_CN2 = 7'd23;
localparam [6:0] S_CN3 = 7'd24;
localparam [6:0] S_CN4 = 7'd25;
localparam [6:0] S_CN5 = 7'd26;
localparam [6:0] S_CN6 = 7'd27;
localparam [6:0] S_LK = 7'd28;
localparam [6:0] S_LK1 = 7'd29;
localparam [6:0] S_LK2 = 7'd30;
localparam [6:0] S_LK3 = 7'd31;
localparam [6:0] S_LK4 = 7'd32;
localparam [6:0] S_LOG = 7'd33;
localparam [6:0] S_LOG1 = 7'd34;
localparam [6:0] S_LOG2 = 7'd35;
localparam [6:0] S_LOG3 = 7'd36;
localparam [6:0] S_LOG4 = 7'd37;
localparam [6:0] S_LOG5 = 7'd38;
localparam [6:0] S_LOCK = 7'd39;
localparam [6:0] S_LOCK2 = 7'd40;
localparam [6:0] S_LOCK3 = 7'd41;
localparam [6:0] S_F_ACC = 7'd42;
localparam [6:0] S_F_ACC2 = 7'd43;
localparam [6:0] S_F_ACC3 = 7'd44;
localparam [6:0] S_F_VEL = 7'd45;
localparam [6:0] S_F_VEL2 = 7'd46;
localparam [6:0] S_F_VEL3 = 7'd47;
localparam [6:0] S_F_VEL4 = 7'd48;
localparam [6:0] S_F_VEL5 = 7'd49;
localparam [6:0] S_F_CODE = 7'd50;
localparam [6:0] S_F_CODE2 = 7'd51;
localparam [6:0] S_O_CARR = 7'd52;
localparam [6:0] S_O_CARR2 = 7'd53;
localparam [6:0] S_O_AID = 7'd54;
localparam [6:0] S_O_CODE = 7'd55;
localparam [6:0] S_O_CODE2 = 7'd56;
localparam [6:0] S_O_CODE3 = 7'd57;
localparam [6:0] S_O_RES = 7'd58;
localparam [6:0] S_O_RES2 = 7'd59;
localparam [6:0] S_O_RES3 = 7'd60;
localparam [6:0] S_NB = 7'd61;
localparam [6:0] S_NB2 = 7'd62;
localparam [6:0] S_WRITE = 7'd63;
localparam [6:0] S_EVENT = 7'd64;
localparam [6:0] S_EVENT2 = 7'd65;
localparam [6:0] S_RECORD = 7'd66;
localparam [6:0] S_PARTIAL = 7'd67;
localparam [6:0] S_INIT_CODE3 = 7'd68;
localparam [6:0] S_LOG2B = 7'd69;
localparam [6:0] U_TERM = 7'd80;
localparam [6:0] U_TERM2 = 7'd81;
localparam [6:0] U_ADD = 7'd82;
localparam [6:0] U_ADD2 = 7'd83;
localparam [6:0] U_ND = 7'd84;
localparam [6:0] U_ND2 = 7'd85;
localparam [6:0] U_ND3 = 7'd86;
localparam [6:0] U_ND4 = 7'd87;
localparam [6:0] U_VEC = 7'd88;
localparam [6:0] U_VEC2 = 7'd89;
localparam [6:0] U_AID = 7'd90;
localparam [6:0] U_AID2 = 7'd91;
localparam [6:0] U_AID3 = 7'd92;
localparam [6:0] U_AID4 = 7'd93;
localparam [6:0] U_AID5 = 7'd94;

/* verilator lint_on UNUSEDPARAM */
