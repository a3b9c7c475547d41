`ifndef DM_DEFS_VH
`define DM_DEFS_VH

// time base
`define DM_SAMPLE_CYCLES 8
`define DM_SLOT_W 3
`define DM_INDEX_W 64

// sample bus
`define DM_SAMPLE_W 6

// command leads in samples
`define DM_CMD_LEAD 4
`define DM_START_LEAD 64
`define DM_SLEW_LEAD 64
`define DM_MEAS_LEAD 64
`define DM_ACQ_LEAD 64
`define DM_UPDATE_LEAD 16384

// code memory
`define DM_CODE_ADDR_W 14
`define DM_CODE_WORDS 13824
`define DM_E1_SLOTS 100
`define DM_GPS_SLOTS 32
`define DM_E1_WORDS_PER_CODE 128
`define DM_GPS_WORDS_PER_CODE 32
`define DM_GPS_BASE_WORD 12800
`define DM_E1_CHIPS 4092
`define DM_GPS_CHIPS 1023
`define DM_E1_SECONDARY 25
`define DM_GPS_SECONDARY 20

// code and carrier phase
`define DM_FRAC_W 32
`define DM_CHIP_W 12
`define DM_CODE_COUNT_W 5
`define DM_SECOND_W 16
`define DM_RATE_W 32
`define DM_CARR_CYCLE_W 32
`define DM_SPACING_W 16
`define DM_HALF_CHIP_SPACING 16'h8000

// replica modes
`define DM_REPLICA_BPSK 2'd0
`define DM_REPLICA_BOC11 2'd1
`define DM_REPLICA_CBOC_PLUS 2'd2
`define DM_REPLICA_CBOC_MINUS 2'd3

// engine commands
`define DM_CMD_OP_W 3
`define DM_CMD_START 3'd1
`define DM_CMD_STOP 3'd2
`define DM_CMD_SLEW 3'd3
`define DM_CMD_MODE 3'd4

// mode word fields
`define DM_MODE_W 64
`define DM_MODE_PILOT_REPLICA 1:0
`define DM_MODE_DATA_REPLICA 3:2
`define DM_MODE_PILOT_SLOT 11:4
`define DM_MODE_DATA_SLOT 19:12
`define DM_MODE_E_SPACING 35:20
`define DM_MODE_VE_SPACING 51:36

// jumps
`define DM_JUMP_NONE 2'd0
`define DM_JUMP_LATE 2'd1
`define DM_JUMP_EARLY 2'd2

// dump port
`define DM_RUN_W 4
`define DM_DUMP_SUMS_W 384
`define DM_ACC_W 32
`define DM_LENGTH_W 18
`define DM_DUMP_PARTIAL 0
`define DM_DUMP_START 1
`define DM_DUMP_MODE_APPLIED 2
`define DM_DUMP_LATE_UPDATE 3
`define DM_DUMP_JUMPED 4
`define DM_DUMP_SLEWED 5
`define DM_DUMP_GPS 6

// latch port
`define DM_LATCH_W 256

// records
`define DM_BEAT_W 64
`define DM_UNIT_BEATS 8
`define DM_REC_MEAS 4'd1
`define DM_REC_DUMP 4'd2
`define DM_REC_ACQ 4'd3
`define DM_REC_EVENT 4'd4
`define DM_REC_SYMBOL 4'd5
`define DM_REC_FRONT_END 4'd6
`define DM_FLAG_DROP 8
`define DM_MEAS_FLAG_EPOCH_DROPPED 9
`define DM_MEAS_FLAG_RUNNING 10
`define DM_MEAS_FLAG_GPS 11
`define DM_DUMP_FLAG_PARTIAL 9
`define DM_DUMP_FLAG_START 10
`define DM_DUMP_FLAG_MODE_APPLIED 11
`define DM_DUMP_FLAG_LATE_UPDATE 12
`define DM_DUMP_FLAG_JUMPED 13
`define DM_DUMP_FLAG_SLEWED 14
`define DM_DUMP_FLAG_OVERRIDE 15
`define DM_ACQ_FLAG_REFUSED 9
`define DM_ACQ_FLAG_LATE 10
`define DM_ACQ_FLAG_TWO_CODES 11
`define DM_ACQ_FLAG_BPSK 12
`define DM_ACQ_FLAG_CAPTURE 13
`define DM_ACQ_FLAG_FLIP 14

// event codes
`define DM_EVT_CODE_LOCK 8'h10
`define DM_EVT_CODE_UNLOCK 8'h11
`define DM_EVT_PHASE_LOCK 8'h12
`define DM_EVT_PHASE_UNLOCK 8'h13
`define DM_EVT_START_LATE 8'h14
`define DM_EVT_UPDATE_LATE 8'h15
`define DM_EVT_RUN_REFUSED 8'h16
`define DM_EVT_PPS_FIRED 8'h20
`define DM_EVT_PPS_SKIPPED 8'h21
`define DM_EVT_TIME_MARK 8'h22
`define DM_EVT_EPOCH_DROPPED 8'h23
`define DM_EVT_BJ_JUMP 8'h30
`define DM_EVT_BJ_VERIFIED 8'h31
`define DM_EVT_BJ_VERIFY_FAILED 8'h32
`define DM_EVT_SYNC_GAINED 8'h40
`define DM_EVT_SYNC_LOST 8'h41
`define DM_EVT_SYNC_STEP 8'h42
`define DM_EVT_DATA_POLARITY 8'h43
`define DM_EVT_TONE_DETECTED 8'h50
`define DM_EVT_TONE_CLEARED 8'h51
`define DM_EVT_OVERLOAD_START 8'h52
`define DM_EVT_OVERLOAD_END 8'h53

// interference mitigation: bus latency in samples, section sample format
`define DM_IFM_LATENCY 1032
`define DM_IFM_PRE_MAX 1023
`define DM_IFM_SEC_W 16
`define DM_IFM_SEC_FRAC 8

// interrupt status bits added after release 1.0
`define DM_IRQ_IFM 21
`define DM_IRQ_RUN_REFUSED 22
`define DM_IRQ_BITS 23

// per-channel status words of dm_bj and dm_sync
`define DM_BJ_STATUS_W 16
`define DM_SYNC_STATUS_W 16

// rings
`define DM_RINGS 4
`define DM_RING_MEAS 0
`define DM_RING_DUMP 1
`define DM_RING_ACQ 2
`define DM_RING_EVENT 3
`define DM_AXI_ADDR_W 40
`define DM_AXI_ID_W 4

`endif
