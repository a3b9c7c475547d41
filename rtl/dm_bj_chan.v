module dm_bj_chan #(
    parameter ENGINES = 4
) (
    input              clk,
    input              rst_n,
    input              read_valid,
    input              decide_valid,
    input      [  4:0] channel,
    input      [  7:0] flags,
    input      [  7:0] jumps,
    input      [ 11:0] cfg,
    input              enable,
    input      [  1:0] replica,
    input              cn0_ok,
    input              early_over_prompt,
    input              early_over_late,
    input              late_over_prompt,
    input              late_over_early,
    input              prompt_over_early,
    input              prompt_over_late,
    input      [ 31:0] ch_bj_enable,
    output reg         bj_valid,
    output reg [  4:0] bj_channel,
    output reg [  1:0] bj_dir,
    output     [ 31:0] bj_verified,
    output     [511:0] bj_status,
    output reg         bj_irq_jump,
    output reg         bj_irq_fail,
    output             evt_push,
    output     [  7:0] evt_code,
    output     [  1:0] evt_dir,
    output     [  5:0] evt_early,
    output     [  5:0] evt_late,
    output     [ 15:0] evt_status,
    output     [  4:0] evt_run,
    output     [ 12:0] evt_window
);

  `include "dm_defs.vh"

  localparam NCH = 8 * ENGINES;
  localparam CHW = (ENGINES == 1) ? 3 : 5;
  localparam COUNT_W = 5;
  localparam AGE_W = 3;
  localparam RUN_W = 5;
  localparam WINDOW_W = 13;
  localparam [AGE_W-1:0] AGE_LAST = 3'd7;
  localparam [WINDOW_W-1:0] WINDOW_MAX = 13'd8191;

  // CH_BJ fields
  localparam CFG_THRESHOLD_LSB = 0;
  localparam CFG_PASS_LSB = 5;
  localparam CFG_WINDOW_LSB = 9;

  // per-channel state
  reg  [ COUNT_W*NCH-1:0] early_reg;
  reg  [ COUNT_W*NCH-1:0] late_reg;
  reg  [         NCH-1:0] frozen_reg;
  reg  [   AGE_W*NCH-1:0] age_reg;
  reg  [       8*NCH-1:0] req_jumps_reg;
  reg  [         NCH-1:0] passed_reg;
  reg  [         NCH-1:0] failed_reg;
  reg  [   RUN_W*NCH-1:0] run_reg;
  reg  [WINDOW_W*NCH-1:0] window_reg;
  reg  [       8*NCH-1:0] requests_reg;
  reg  [       2*NCH-1:0] dir_reg;
  reg  [         NCH-1:0] timeout_reg;
  reg  [            31:0] verified_reg;

  // state of the channel under decision
  reg  [     COUNT_W-1:0] cur_early_reg;
  reg  [     COUNT_W-1:0] cur_late_reg;
  reg                     cur_frozen_reg;
  reg  [       AGE_W-1:0] cur_age_reg;
  reg  [             7:0] cur_req_jumps_reg;
  reg                     cur_passed_reg;
  reg                     cur_failed_reg;
  reg  [       RUN_W-1:0] cur_run_reg;
  reg  [    WINDOW_W-1:0] cur_window_reg;
  reg  [             7:0] cur_requests_reg;
  reg  [             1:0] cur_dir_reg;
  reg                     cur_timeout_reg;

  wire [         CHW-1:0] ch_index = channel[CHW-1:0];

  // read
  always @(posedge clk) begin
    if (read_valid) begin
      cur_early_reg     <= early_reg[COUNT_W*ch_index+:COUNT_W];
      cur_late_reg      <= late_reg[COUNT_W*ch_index+:COUNT_W];
      cur_frozen_reg    <= frozen_reg[ch_index];
      cur_age_reg       <= age_reg[AGE_W*ch_index+:AGE_W];
      cur_req_jumps_reg <= req_jumps_reg[8*ch_index+:8];
      cur_passed_reg    <= passed_reg[ch_index];
      cur_failed_reg    <= failed_reg[ch_index];
      cur_run_reg       <= run_reg[RUN_W*ch_index+:RUN_W];
      cur_window_reg    <= window_reg[WINDOW_W*ch_index+:WINDOW_W];
      cur_requests_reg  <= requests_reg[8*ch_index+:8];
      cur_dir_reg       <= dir_reg[2*ch_index+:2];
      cur_timeout_reg   <= timeout_reg[ch_index];
    end
  end

  // effective settings
  wire [COUNT_W:0] threshold = (cfg[CFG_THRESHOLD_LSB+:COUNT_W] == 5'd0) ?
      6'd32 : {1'b0, cfg[CFG_THRESHOLD_LSB+:COUNT_W]};
  wire [RUN_W-1:0] pass_length = (cfg[CFG_PASS_LSB+:4] == 4'd0) ? 5'd16 : {1'b0, cfg[CFG_PASS_LSB+:4]};
  wire [WINDOW_W-1:0] window_limit = 13'd32 << cfg[CFG_WINDOW_LSB+:3];
  wire [COUNT_W-1:0] counter_cap = threshold[COUNT_W-1:0] - 5'd1;

  wire start = flags[`DM_DUMP_START];
  wire partial = flags[`DM_DUMP_PARTIAL];
  wire jumped = flags[`DM_DUMP_JUMPED];
  wire moved = flags[`DM_DUMP_MODE_APPLIED] | flags[`DM_DUMP_SLEWED];
  wire bpsk = replica == `DM_REPLICA_BPSK;

  // decision
  reg [COUNT_W-1:0] early;
  reg [COUNT_W-1:0] late;
  reg frozen;
  reg [AGE_W-1:0] age;
  reg [7:0] req_jumps;
  reg passed;
  reg failed;
  reg [RUN_W-1:0] run;
  reg [WINDOW_W-1:0] window;
  reg [7:0] requests;
  reg [1:0] dir;
  reg timeout;
  reg decide;
  reg early_win;
  reg late_win;
  reg [COUNT_W:0] early_new;
  reg [COUNT_W:0] late_new;
  reg [COUNT_W-1:0] early_down;
  reg [COUNT_W-1:0] late_down;
  reg request;
  reg [1:0] request_dir;
  reg qualify;
  reg pass;
  reg fail;

  always @(*) begin
    early       = cur_early_reg;
    late        = cur_late_reg;
    frozen      = cur_frozen_reg;
    age         = cur_age_reg;
    req_jumps   = cur_req_jumps_reg;
    passed      = cur_passed_reg;
    failed      = cur_failed_reg;
    run         = cur_run_reg;
    window      = cur_window_reg;
    requests    = cur_requests_reg;
    dir         = cur_dir_reg;
    timeout     = cur_timeout_reg;
    early_win   = 1'b0;
    late_win    = 1'b0;
    early_new   = {(COUNT_W + 1) {1'b0}};
    late_new    = {(COUNT_W + 1) {1'b0}};
    early_down  = {COUNT_W{1'b0}};
    late_down   = {COUNT_W{1'b0}};
    request     = 1'b0;
    request_dir = `DM_JUMP_NONE;
    qualify     = 1'b0;
    pass        = 1'b0;
    fail        = 1'b0;

    // start
    if (start) begin
      early    = {COUNT_W{1'b0}};
      late     = {COUNT_W{1'b0}};
      frozen   = 1'b0;
      age      = {AGE_W{1'b0}};
      passed   = 1'b0;
      failed   = 1'b0;
      run      = {RUN_W{1'b0}};
      window   = {WINDOW_W{1'b0}};
      requests = 8'd0;
      dir      = `DM_JUMP_NONE;
      timeout  = 1'b0;
    end
    decide = !frozen && !partial;

    // jump seen or timed out
    if (frozen) begin
      if (jumps != req_jumps) begin
        frozen = 1'b0;
        early  = {COUNT_W{1'b0}};
        late   = {COUNT_W{1'b0}};
        run    = {RUN_W{1'b0}};
      end else if (age == AGE_LAST) begin
        frozen  = 1'b0;
        timeout = 1'b1;
        early   = {COUNT_W{1'b0}};
        late    = {COUNT_W{1'b0}};
        run     = {RUN_W{1'b0}};
      end else begin
        age = age + 3'd1;
      end
    end else if (jumped) begin
      early = {COUNT_W{1'b0}};
      late  = {COUNT_W{1'b0}};
      run   = {RUN_W{1'b0}};
    end

    // mode change or slew
    if (moved) begin
      early = {COUNT_W{1'b0}};
      late  = {COUNT_W{1'b0}};
      run   = {RUN_W{1'b0}};
    end

    if (decide && !enable) begin
      early = {COUNT_W{1'b0}};
      late  = {COUNT_W{1'b0}};
      run   = {RUN_W{1'b0}};
    end else if (decide) begin
      // side counters
      early_win  = !bpsk && early_over_prompt && early_over_late;
      late_win   = !bpsk && late_over_prompt && late_over_early;
      early_down = (early == 5'd0) ? 5'd0 : early - 5'd1;
      late_down  = (late == 5'd0) ? 5'd0 : late - 5'd1;
      if (bpsk) begin
        early_new = 6'd0;
        late_new  = 6'd0;
      end else begin
        early_new = early_win ? {1'b0, early} + 6'd1 :
            {1'b0, (early_down > counter_cap) ? counter_cap : early_down};
        late_new = late_win ? {1'b0, late} + 6'd1 :
            {1'b0, (late_down > counter_cap) ? counter_cap : late_down};
      end
      if (early_win && early_new >= threshold) begin
        request     = 1'b1;
        request_dir = `DM_JUMP_LATE;
      end
      if (late_win && late_new >= threshold) begin
        request     = 1'b1;
        request_dir = `DM_JUMP_EARLY;
      end
      early = early_new[COUNT_W-1:0];
      late  = late_new[COUNT_W-1:0];

      // verification
      if (!passed && !failed) begin
        window  = (window == WINDOW_MAX) ? window : window + 13'd1;
        qualify = prompt_over_early && prompt_over_late && cn0_ok;
        run     = qualify ? run + 5'd1 : 5'd0;
        if (run >= pass_length) begin
          pass   = 1'b1;
          passed = 1'b1;
        end else if (window >= window_limit && !request) begin
          fail   = 1'b1;
          failed = 1'b1;
        end
      end

      // request
      if (request) begin
        frozen    = 1'b1;
        req_jumps = jumps;
        age       = {AGE_W{1'b0}};
        early     = {COUNT_W{1'b0}};
        late      = {COUNT_W{1'b0}};
        run       = {RUN_W{1'b0}};
        requests  = requests + 8'd1;
        dir       = request_dir;
      end
    end
  end

  // write back
  always @(posedge clk) begin
    if (!rst_n) begin
      early_reg     <= {COUNT_W * NCH{1'b0}};
      late_reg      <= {COUNT_W * NCH{1'b0}};
      frozen_reg    <= {NCH{1'b0}};
      age_reg       <= {AGE_W * NCH{1'b0}};
      req_jumps_reg <= {8 * NCH{1'b0}};
      passed_reg    <= {NCH{1'b0}};
      failed_reg    <= {NCH{1'b0}};
      run_reg       <= {RUN_W * NCH{1'b0}};
      window_reg    <= {WINDOW_W * NCH{1'b0}};
      requests_reg  <= {8 * NCH{1'b0}};
      dir_reg       <= {2 * NCH{1'b0}};
      timeout_reg   <= {NCH{1'b0}};
    end else if (decide_valid) begin
      early_reg[COUNT_W*ch_index+:COUNT_W]    <= early;
      late_reg[COUNT_W*ch_index+:COUNT_W]     <= late;
      frozen_reg[ch_index]                    <= frozen;
      age_reg[AGE_W*ch_index+:AGE_W]          <= age;
      req_jumps_reg[8*ch_index+:8]            <= req_jumps;
      passed_reg[ch_index]                    <= passed;
      failed_reg[ch_index]                    <= failed;
      run_reg[RUN_W*ch_index+:RUN_W]          <= run;
      window_reg[WINDOW_W*ch_index+:WINDOW_W] <= window;
      requests_reg[8*ch_index+:8]             <= requests;
      dir_reg[2*ch_index+:2]                  <= dir;
      timeout_reg[ch_index]                   <= timeout;
    end
  end

  // requests and interrupt pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      bj_valid    <= 1'b0;
      bj_channel  <= 5'd0;
      bj_dir      <= `DM_JUMP_NONE;
      bj_irq_jump <= 1'b0;
      bj_irq_fail <= 1'b0;
    end else begin
      bj_valid    <= decide_valid & request;
      bj_irq_jump <= decide_valid & request;
      bj_irq_fail <= decide_valid & fail;
      if (decide_valid && request) begin
        bj_channel <= channel;
        bj_dir     <= request_dir;
      end
    end
  end

  // verified levels, which follow the enables through reset as well
  reg     [31:0] passed_next;
  integer        c;
  always @(*) begin
    passed_next = {32{1'b0}};
    for (c = 0; c < NCH; c = c + 1) begin
      passed_next[c] = rst_n && ((decide_valid && channel == c[4:0]) ? passed : passed_reg[c]);
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < 32; c = c + 1) begin
      verified_reg[c] <= (c < NCH) && (passed_next[c] || !ch_bj_enable[c]);
    end
  end

  assign bj_verified = verified_reg;

  // status words
  genvar g;
  generate
    for (g = 0; g < 32; g = g + 1) begin : g_status
      if (g < NCH) begin : g_present
        assign bj_status[16*g+:16] = {
          requests_reg[8*g+:8],
          2'b00,
          dir_reg[2*g+:2],
          timeout_reg[g],
          frozen_reg[g],
          failed_reg[g],
          passed_reg[g]
        };
      end else begin : g_absent
        assign bj_status[16*g+:16] = 16'd0;
      end
    end
  endgenerate

  // event entry
  assign evt_push = decide_valid & (request | pass | fail);
  assign evt_code = request ? `DM_EVT_BJ_JUMP : pass ? `DM_EVT_BJ_VERIFIED : `DM_EVT_BJ_VERIFY_FAILED;
  assign evt_dir = request_dir;
  assign evt_early = early_new;
  assign evt_late = late_new;
  assign evt_status = {requests, 2'b00, dir, timeout, frozen, failed, passed};
  assign evt_run = run;
  assign evt_window = window;

  wire unused_flags = &{1'b0, flags[7:6], flags[`DM_DUMP_LATE_UPDATE]};

endmodule
