`include "dm_ifm_defs.vh"

module tb_regs_sync;

  localparam int ENGINES = 2;
  localparam int CHANNELS = 8 * ENGINES;
  localparam int PAGES = 32;
  localparam int SAMPLE_CYCLES = 8;
  localparam int WATCHDOG = 200000;
  localparam logic [63:0] SAMPLE_BASE = 64'h0000_0001_ffff_fff0;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // page offsets
  localparam int OFF_CMD = 'h00;
  localparam int OFF_STATUS = 'h04;
  localparam int OFF_MODE = 'h08;
  localparam int OFF_SPACING = 'h0C;
  localparam int OFF_BJ = 'h10;
  localparam int OFF_LOOP = 'h14;
  localparam int LOOP_WORDS = 10;
  localparam int OFF_START_LO = 'h3C;
  localparam int OFF_START_HI = 'h40;
  localparam int OFF_START_FRAC = 'h44;
  localparam int OFF_START_POS = 'h48;
  localparam int OFF_START_SEC = 'h4C;
  localparam int OFF_START_CARR = 'h50;
  localparam int OFF_CODE_RATE = 'h54;
  localparam int OFF_CARR_RATE = 'h58;
  localparam int OFF_SLEW_FRAC = 'h5C;
  localparam int OFF_SLEW_CHIPS = 'h60;
  localparam int OFF_BJ_STATUS = 'h70;
  localparam int OFF_SYNC_STATUS = 'h74;
  localparam int OPERAND_OFFSETS[12] = '{
      OFF_MODE,
      OFF_SPACING,
      OFF_START_LO,
      OFF_START_HI,
      OFF_START_FRAC,
      OFF_START_POS,
      OFF_START_SEC,
      OFF_START_CARR,
      OFF_CODE_RATE,
      OFF_CARR_RATE,
      OFF_SLEW_FRAC,
      OFF_SLEW_CHIPS
  };

  // global addresses
  localparam int ADDR_IRQ_STATUS = 'h10010;
  localparam int ADDR_IRQ_ENABLE = 'h10014;
  localparam int ADDR_SYNC_CFG = 'h10034;
  localparam int ADDR_TM_STATUS = 'h10240;
  localparam int ADDR_PPS_PERIOD_FRAC = 'h10250;
  localparam int PAGE_BASE = 'h11000;
  localparam int PAGE_STRIDE = 'h80;

  // acquisition addresses
  localparam int ADDR_ACQ_CMD = 'h10400;
  localparam int ADDR_ACQ_CAPTURE_LO = 'h10408;
  localparam int ADDR_ACQ_CAPTURE_HI = 'h1040C;
  localparam int ADDR_ACQ_CAPTURE_DWELLS = 'h10410;
  localparam int ADDR_ACQ_SEARCH = 'h10414;
  localparam int ADDR_ACQ_CENTRE = 'h10418;
  localparam int ADDR_ACQ_UNMAPPED = 'h10424;

  // interference mitigation block
  localparam int ADDR_IFM_MODE = 'h10100;
  localparam int ADDR_IFM_BLANK = 'h10104;
  localparam int ADDR_IFM_BLANK_WINDOW = 'h10108;
  localparam int ADDR_IFM_OVERLOAD = 'h1010C;
  localparam int ADDR_IFM_NOTCH_A = 'h10110;
  localparam int ADDR_IFM_NOTCH_B = 'h10114;
  localparam int ADDR_IFM_GAIN = 'h10120;
  localparam int ADDR_IFM_GAIN_TARGET = 'h10124;
  localparam int ADDR_IFM_GAIN_HYST = 'h10128;
  localparam int ADDR_IFM_CTRL = 'h10130;
  localparam int ADDR_IFM_STATUS = 'h10140;
  localparam int ADDR_IFM_GAIN_NOW = 'h10144;
  localparam int ADDR_IFM_FREQ = 'h10148;
  localparam int ADDR_IFM_RATIO = 'h1014C;
  localparam int ADDR_IFM_BLANKED = 'h10150;
  localparam int ADDR_IFM_SATURATED = 'h10154;
  localparam int ADDR_IFM_EVENTS_LOST = 'h10158;
  localparam int IFM_SETTINGS = 9;
  localparam int IFM_ADDRESS[IFM_SETTINGS] = '{
      ADDR_IFM_MODE,
      ADDR_IFM_BLANK,
      ADDR_IFM_BLANK_WINDOW,
      ADDR_IFM_OVERLOAD,
      ADDR_IFM_NOTCH_A,
      ADDR_IFM_NOTCH_B,
      ADDR_IFM_GAIN,
      ADDR_IFM_GAIN_TARGET,
      ADDR_IFM_GAIN_HYST
  };
  localparam logic [31:0] IFM_MASK[IFM_SETTINGS] = '{
      32'h0000_00ff,
      32'hfff0_0fff,
      32'h03ff_03ff,
      32'h00ff_ffff,
      32'hff1f_ffff,
      32'hffff_ffff,
      32'h1f3f_0fff,
      32'h003f_ffff,
      32'h003f_ffff
  };
  localparam logic [31:0] IFM_RESET[IFM_SETTINGS] = '{
      32'h0000_0000,
      32'hc780_0180,
      32'h0010_0008,
      32'h0004_5060,
      32'h370f_67a8,
      32'h0028_0050,
      32'h0c0c_0100,
      32'h0000_0100,
      32'h0000_0020
  };
  // addresses of the block that no register uses read as 0 with OKAY
  localparam int IFM_UNUSED[6] = '{'h10118, 'h1011C, 'h1012C, 'h10134, 'h1015C, 'h1017C};

  string mode;
  int    accesses;
  int    request_pct;
  int    gap_max;

  logic clk = 1'b0;
  logic rst_n;
  logic sample_valid;
  logic [63:0] sample_index;

  logic awvalid;
  wire awready;
  logic [16:0] awaddr;
  logic wvalid;
  wire wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  wire bvalid;
  logic bready;
  wire [1:0] bresp;
  logic arvalid;
  wire arready;
  logic [16:0] araddr;
  wire rvalid;
  logic rready;
  wire [31:0] rdata;
  wire [1:0] rresp;

  wire cmd_valid;
  wire [4:0] cmd_channel;
  wire [2:0] cmd_op;
  wire [63:0] cmd_index;
  wire [63:0] cmd_start_index;
  wire [64:0] cmd_code_phase;
  wire [31:0] cmd_carr_phase;
  wire [31:0] cmd_code_rate;
  wire [31:0] cmd_carr_rate;
  wire [63:0] cmd_slew;
  wire [63:0] cmd_mode;
  wire [63:0] ch_pilot_replica;
  wire [10239:0] ch_loop_cfg;
  wire [511:0] ch_bj_cfg;
  wire [31:0] ch_bj_enable;
  wire [63:0] ch_sec_sel;
  logic [ENGINES-1:0] run_valid;
  logic [5*ENGINES-1:0] run_channel;
  logic [ENGINES-1:0] start_late_valid;
  logic [5*ENGINES-1:0] start_late_channel;
  logic [ENGINES-1:0] mode_applied_valid;
  logic [5*ENGINES-1:0] mode_applied_channel;
  wire [31:0] sync_cfg;
  wire [31:0] pps_period_frac;
  wire irq;

  logic [511:0] bj_status;
  logic [511:0] sync_status;
  logic bj_irq_jump;
  logic bj_irq_fail;
  logic sync_irq;
  logic [7:0] tm_missed;
  logic sync_slew_valid;
  wire sync_slew_ready;
  logic [4:0] sync_slew_channel;
  logic [31:0] sync_slew_chips;
  logic [31:0] trk_stale;
  logic [4*CHANNELS-1:0] ch_state;

  logic acq_cmd_hold;

  wire [`DM_IFM_CFG_W-1:0] cfg_pending;
  wire cfg_pending_valid;
  logic cfg_taken;
  wire [1:0] notch_restart;
  logic [`DM_IFM_STATUS_W-1:0] ifm_status;
  logic ifm_irq;
  wire capture_start;
  wire [63:0] capture_index;
  wire [2:0] capture_dwells;
  wire search_start;
  wire [7:0] search_slot_a;
  wire [7:0] search_slot_b;
  wire search_two_codes;
  wire search_bpsk;
  wire [31:0] search_centre;
  wire [63:0] acq_cmd_index;

  always #1 clk = ~clk;

  dm_regs #(
      .ENGINES   (ENGINES),
      .FFT_POINTS(4096),
      .DWELLS    (1)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (awvalid),
      .s_axil_awready      (awready),
      .s_axil_awaddr       (awaddr),
      .s_axil_awprot       (3'd0),
      .s_axil_wvalid       (wvalid),
      .s_axil_wready       (wready),
      .s_axil_wdata        (wdata),
      .s_axil_wstrb        (wstrb),
      .s_axil_bvalid       (bvalid),
      .s_axil_bready       (bready),
      .s_axil_bresp        (bresp),
      .s_axil_arvalid      (arvalid),
      .s_axil_arready      (arready),
      .s_axil_araddr       (araddr),
      .s_axil_arprot       (3'd0),
      .s_axil_rvalid       (rvalid),
      .s_axil_rready       (rready),
      .s_axil_rdata        (rdata),
      .s_axil_rresp        (rresp),
      .sample_valid        (sample_valid),
      .sample_index        (sample_index),
      .fe_phase            (),
      .fe_realign          (),
      .fe_dc_enable        (),
      .fe_dc_freeze        (),
      .fe_dc_shift         (),
      .fe_agc_window       (),
      .fe_agc_threshold    (),
      .fe_agc_target       (),
      .fe_agc_hysteresis   (),
      .fe_agc_gain_min     (),
      .fe_agc_gain_max     (),
      .fe_agc_freeze       (),
      .fe_agc_manual       (),
      .fe_agc_manual_gain  (),
      .fe_aligned          (1'b0),
      .fe_change_position  (3'd0),
      .fe_agc_count        (22'd0),
      .fe_dc_i             (6'd0),
      .fe_dc_q             (6'd0),
      .fe_agc_gain         (6'd0),
      .fe_aligned_event    (1'b0),
      .cfg_pending         (cfg_pending),
      .cfg_pending_valid   (cfg_pending_valid),
      .cfg_taken           (cfg_taken),
      .notch_restart       (notch_restart),
      .ifm_status          (ifm_status),
      .ifm_irq             (ifm_irq),
      .fe_agc_window_event (1'b0),
      .cm_valid            (),
      .cm_ready            (1'b1),
      .cm_write            (),
      .cm_addr             (),
      .cm_wdata            (),
      .cm_rvalid           (1'b0),
      .cm_rdata            (32'd0),
      .cmd_valid           (cmd_valid),
      .cmd_channel         (cmd_channel),
      .cmd_op              (cmd_op),
      .cmd_index           (cmd_index),
      .cmd_start_index     (cmd_start_index),
      .cmd_code_phase      (cmd_code_phase),
      .cmd_carr_phase      (cmd_carr_phase),
      .cmd_code_rate       (cmd_code_rate),
      .cmd_carr_rate       (cmd_carr_rate),
      .cmd_slew            (cmd_slew),
      .cmd_mode            (cmd_mode),
      .ch_state            (ch_state),
      .ch_late_count       ('0),
      .mode_applied_valid  (mode_applied_valid),
      .mode_applied_channel(mode_applied_channel),
      .start_late_valid    (start_late_valid),
      .start_late_channel  (start_late_channel),
      .run_valid           (run_valid),
      .run_channel         (run_channel),
      .ev_valid            ('0),
      .ev_channel          ('0),
      .ev_code             ('0),
      .trk_status          ('0),
      .trk_dump_overrun    ('0),
      .trk_evt_overrun     ('0),
      .ch_loop_cfg         (ch_loop_cfg),
      .ch_bj_cfg           (ch_bj_cfg),
      .ch_bj_enable        (ch_bj_enable),
      .ch_pilot_replica    (ch_pilot_replica),
      .ch_sec_sel          (ch_sec_sel),
      .sec_code            (),
      .bj_status           (bj_status),
      .sync_status         (sync_status),
      .bj_irq_jump         (bj_irq_jump),
      .bj_irq_fail         (bj_irq_fail),
      .sync_irq            (sync_irq),
      .sync_cfg            (sync_cfg),
      .sync_slew_valid     (sync_slew_valid),
      .sync_slew_ready     (sync_slew_ready),
      .sync_slew_channel   (sync_slew_channel),
      .sync_slew_chips     (sync_slew_chips),
      .trk_stale           (trk_stale),
      .meas_start          (),
      .meas_stop           (),
      .meas_origin         (),
      .meas_index          (),
      .global_pending      (),
      .global_period       (),
      .global_applied      (1'b0),
      .meas_running        (1'b0),
      .meas_busy           (1'b0),
      .meas_epoch          (1'b0),
      .meas_epoch_number   (32'd0),
      .meas_dropped_count  (16'd0),
      .meas_late           (1'b0),
      .meas_dropped        (1'b0),
      .pps_mode            (),
      .pps_time            (),
      .pps_arm             (),
      .pps_period          (),
      .pps_period_frac     (pps_period_frac),
      .pps_width           (),
      .pps_armed           (1'b0),
      .pps_fired           (1'b0),
      .pps_skipped         (1'b0),
      .pps_qerr            (32'd0),
      .tm_valid            (1'b0),
      .tm_time             (96'd0),
      .tm_missed           (tm_missed),
      .capture_start       (capture_start),
      .capture_index       (capture_index),
      .capture_dwells      (capture_dwells),
      .search_start        (search_start),
      .search_slot_a       (search_slot_a),
      .search_slot_b       (search_slot_b),
      .search_two_codes    (search_two_codes),
      .search_bpsk         (search_bpsk),
      .search_centre       (search_centre),
      .acq_cmd_index       (acq_cmd_index),
      .acq_half_span       (),
      .acq_dwells          (),
      .twiddle_ready       (1'b0),
      .capture_busy        (1'b0),
      .search_busy         (1'b0),
      .capture_done        (1'b0),
      .search_done         (1'b0),
      .cmd_refused         (1'b0),
      .capture_late        (1'b0),
      .acq_cmd_hold        (acq_cmd_hold),
      .ring_base           (),
      .ring_size           (),
      .ring_enable         (),
      .ring_restart        (),
      .ring_cons           (),
      .coal_count          (),
      .coal_time           (),
      .coal_clear          (),
      .ring_prod           ('0),
      .ring_alloc          ('0),
      .ring_drops          ('0),
      .ring_halted         ('0),
      .ring_stopped        ('0),
      .ring_fail           ('0),
      .ring_resp           ('0),
      .irq_coal_set        ('0),
      .irq_halt_set        ('0),
      .irq                 (irq)
  );

  longint cycle;
  int failures;
  bit finished;

  task automatic fail(input string reason);
    failures++;
    if (!finished) begin
      finished = 1;
      $display("TEST FAILED: cycle %0d: %s", cycle, reason);
      $fatal(1, "%s", reason);
    end
  endtask

  function automatic bit chance(input int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

  // ------------------------------------------------------------------
  // model of the channel pages, written from registers.rst
  typedef struct packed {
    logic        valid;
    logic [4:0]  channel;
    logic [2:0]  op;
    logic [63:0] index;
    logic [63:0] start_index;
    logic [64:0] code_phase;
    logic [31:0] carr_phase;
    logic [31:0] code_rate;
    logic [31:0] carr_rate;
    logic [63:0] slew;
    logic [63:0] mode;
  } command_t;

  logic [31:0] page[PAGES][int];
  command_t expected_cmd[longint];
  bit expected_ready[longint];
  longint fw_slew_sample[PAGES];
  longint sync_void_stale;
  longint sync_void_with_command;
  longint sync_held;
  int state_pct;
  int stale_pct;
  bit force_request;
  logic [4:0] force_channel;
  bit fw_command_in[longint];
  longint fw_commands;
  longint sync_sent;
  longint sync_absent;
  longint sync_deferred;
  longint sync_same_sample;

  function automatic logic [31:0] page_word(input int channel, input int offset);
    return page[channel].exists(offset) ? page[channel][offset] : 32'd0;
  endfunction

  function automatic command_t page_command(input int channel);
    command_t command;
    command.valid = 1;
    command.channel = 5'(channel);
    command.start_index = {page_word(channel, OFF_START_HI), page_word(channel, OFF_START_LO)};
    command.code_phase = {
      page_word(channel, OFF_START_SEC) [15:0],
      page_word(channel, OFF_START_POS) [16:0],
      page_word(channel, OFF_START_FRAC)
    };
    command.carr_phase = page_word(channel, OFF_START_CARR);
    command.code_rate = page_word(channel, OFF_CODE_RATE);
    command.carr_rate = page_word(channel, OFF_CARR_RATE);
    command.slew = {page_word(channel, OFF_SLEW_CHIPS), page_word(channel, OFF_SLEW_FRAC)};
    command.mode = {12'd0, page_word(channel, OFF_SPACING), page_word(channel, OFF_MODE) [19:0]};
    return command;
  endfunction

  function automatic logic [31:0] stored(input int offset, input logic [31:0] data);
    case (offset)
      OFF_MODE: return data & 32'h013fffff;
      OFF_BJ: return data & 32'h0000ffff;
      OFF_LOOP: return data & 32'h0fff077f;
      OFF_LOOP + 4, OFF_LOOP + 8, OFF_LOOP + 12, OFF_LOOP + 16, OFF_LOOP + 20, OFF_LOOP + 24:
      return data & 32'h001fffff;
      OFF_START_POS: return data & 32'h0001ffff;
      OFF_START_SEC: return data & 32'h0000ffff;
      default: return data;
    endcase
  endfunction

  // ------------------------------------------------------------------
  // loop fields of the shadow, pending and active sets, from registers.rst
  typedef struct packed {
    logic [LOOP_WORDS-1:0][31:0] loop;
    logic [15:0] bj;
    logic bj_enable;
    logic [1:0] pilot;
    logic [1:0] sec;
  } loop_set_t;

  loop_set_t active_set[PAGES];
  loop_set_t pending_set[PAGES];
  loop_set_t start_set[PAGES];
  loop_set_t replaced_set[PAGES];
  bit apply_pending[PAGES];
  bit replaced_held[PAGES];
  longint guard_first[PAGES];
  longint guard_last[PAGES];
  int apply_due[longint];
  loop_set_t apply_due_set[longint];
  int start_answer[longint];
  bit start_refuse[longint];
  longint starts_taken;
  longint starts_refused;
  longint applied_taken;
  longint applied_ignored;
  longint applied_replaced;
  int applied_pct;

  function automatic loop_set_t shadow_set(input int channel);
    loop_set_t set;
    logic [31:0] mode_word;
    mode_word = page_word(channel, OFF_MODE);
    for (int w = 0; w < LOOP_WORDS; w++) set.loop[w] = page_word(channel, OFF_LOOP + 4 * w);
    set.bj = page_word(channel, OFF_BJ) [15:0];
    set.bj_enable = mode_word[24];
    set.pilot = mode_word[1:0];
    set.sec = mode_word[21:20];
    return set;
  endfunction

  function automatic loop_set_t output_set(input int channel);
    loop_set_t set;
    for (int w = 0; w < LOOP_WORDS; w++) set.loop[w] = ch_loop_cfg[320*channel+32*w+:32];
    set.bj = ch_bj_cfg[16*channel+:16];
    set.bj_enable = ch_bj_enable[channel];
    set.pilot = ch_pilot_replica[2*channel+:2];
    set.sec = ch_sec_sel[2*channel+:2];
    return set;
  endfunction

  // the engine: a START is answered in the next cycle, refused when its start
  // index is less than START_LEAD samples after its write; a STOP is accepted
  task automatic engine_answer();
    int engine;
    run_valid <= '0;
    start_late_valid <= '0;
    if (cmd_valid !== 1'b1 || int'(cmd_channel) >= CHANNELS) return;
    engine = int'(cmd_channel) / 8;
    if (cmd_op == 3'd1) begin
      if (cmd_start_index < cmd_index + 64'd64) begin
        start_late_valid[engine] <= 1'b1;
        start_late_channel[5*engine+:5] <= cmd_channel;
        start_refuse[cycle+1] = 1;
      end else begin
        run_valid[engine] <= 1'b1;
        run_channel[5*engine+:5] <= cmd_channel;
      end
      start_answer[cycle+1] = int'(cmd_channel);
    end else if (cmd_op == 3'd2) begin
      run_valid[engine] <= 1'b1;
      run_channel[5*engine+:5] <= cmd_channel;
    end
  endtask

  // mode_applied pulses at random on any channel, or one on a given channel
  bit force_applied;
  int force_applied_channel;

  // pulses at given offsets from the next APPLY handshake cycle of a channel
  int pulse_offsets[$];
  int pulse_channel;
  int applied_due[longint];
  longint command_cycle[PAGES];

  task automatic drive_applied();
    for (int e = 0; e < ENGINES; e++) begin
      mode_applied_valid[e] <= chance(applied_pct);
      mode_applied_channel[5*e+:5] <= 5'(8 * e + $urandom_range(7, 0));
    end
    if (force_applied) begin
      mode_applied_valid[force_applied_channel/8] <= 1'b1;
      mode_applied_channel[5*(force_applied_channel/8)+:5] <= 5'(force_applied_channel);
      force_applied = 0;
    end
  endtask

  // after the write monitor, so that a pulse can fall in the cycle after a
  // handshake
  task automatic drive_scheduled();
    int channel;
    if (!applied_due.exists(cycle + 1)) return;
    channel = applied_due[cycle+1];
    mode_applied_valid[channel/8] <= 1'b1;
    mode_applied_channel[5*(channel/8)+:5] <= 5'(channel);
    applied_due.delete(cycle + 1);
  endtask

  // the outputs of the cycle that ended against the model, then that
  // cycle's events in the model
  task automatic loop_step();
    int channel;
    bit taken;
    for (int c = 0; c < CHANNELS; c++)
      if (output_set(c) !== active_set[c])
        fail($sformatf("channel %0d: active loop fields %h, model %h", c, output_set(c),
                       active_set[c]));
    for (int c = CHANNELS; c < PAGES; c++) active_set[c] = '0;

    // an accepted START discards the pending set and a pulse of its cycle
    taken = start_answer.exists(cycle) && !start_refuse.exists(cycle);
    for (int e = 0; e < ENGINES; e++) begin
      if (mode_applied_valid[e] !== 1'b1) continue;
      channel = int'(mode_applied_channel[5*e+:5]);
      if (taken && start_answer[cycle] == channel) continue;
      if (cycle >= guard_first[channel] && cycle <= guard_last[channel]) begin
        if (replaced_held[channel]) begin
          active_set[channel] = replaced_set[channel];
          replaced_held[channel] = 0;
          applied_replaced++;
        end else if (apply_pending[channel]) applied_ignored++;
        continue;
      end
      if (!apply_pending[channel]) continue;
      active_set[channel] = pending_set[channel];
      apply_pending[channel] = 0;
      applied_taken++;
    end
    if (start_answer.exists(cycle)) begin
      channel = start_answer[cycle];
      if (start_refuse.exists(cycle)) starts_refused++;
      else begin
        active_set[channel] = start_set[channel];
        apply_pending[channel] = 0;
        replaced_held[channel] = 0;
        guard_last[channel] = -1;
        starts_taken++;
      end
    end
    if (apply_due.exists(cycle)) begin
      channel = apply_due[cycle];
      if (!(cycle >= guard_first[channel] && cycle <= guard_last[channel])) begin
        replaced_set[channel]  = pending_set[channel];
        replaced_held[channel] = apply_pending[channel];
      end
      pending_set[channel] = apply_due_set[cycle];
      apply_pending[channel] = 1;
      guard_first[channel] = cycle + 1;
      guard_last[channel] = cycle + 16;
    end
    start_answer.delete(cycle);
    start_refuse.delete(cycle);
    apply_due.delete(cycle);
    apply_due_set.delete(cycle);
  endtask

  // ------------------------------------------------------------------
  // write monitor: the handshake cycle is the later of the two handshakes
  bit aw_seen;
  bit w_seen;
  logic [16:0] aw_seen_addr;
  logic [31:0] w_seen_data;
  logic [3:0] w_seen_strb;
  bit pending_write;
  int pending_channel;
  int pending_offset;
  logic [31:0] pending_data;
  longint sample_now;

  task automatic write_handshake(input logic [16:0] address, input logic [31:0] data,
                                 input logic [3:0] strobe);
    int channel;
    int offset;
    logic [3:0] bits;
    command_t command;
    if (strobe != 4'hf || address < PAGE_BASE || address >= PAGE_BASE + PAGES * PAGE_STRIDE) return;
    channel = (int'(address) - PAGE_BASE) / PAGE_STRIDE;
    offset  = (int'(address) - PAGE_BASE) % PAGE_STRIDE;
    if (channel >= CHANNELS) return;
    if (offset == OFF_CMD) begin
      bits = data[3:0];
      if (bits == 4'd0 || (bits & (bits - 4'd1)) != 4'd0) return;
      command = page_command(channel);
      command.op = bits[0] ? 3'd1 : bits[1] ? 3'd2 : bits[2] ? 3'd3 : 3'd4;
      command.index = sample_index;
      expected_cmd[cycle+2] = command;
      if (bits[2]) fw_slew_sample[channel] = sample_now;
      fw_command_in[sample_now] = 1;
      fw_commands++;
      if (bits[0]) start_set[channel] = shadow_set(channel);
      if (bits[3]) begin
        apply_due[cycle+1] = channel;
        apply_due_set[cycle+1] = shadow_set(channel);
      end
      command_cycle[channel] = cycle;
      if (channel == pulse_channel) begin
        foreach (pulse_offsets[k]) applied_due[cycle+pulse_offsets[k]] = channel;
        pulse_offsets.delete();
      end
    end else begin
      pending_write = 1;
      pending_channel = channel;
      pending_offset = offset;
      pending_data = stored(offset, data);
    end
  endtask

  // ------------------------------------------------------------------
  // sync slew source
  longint reset_end;
  bit request_up;
  longint request_since;

  task automatic sync_decision();
    command_t command;
    longint   sample;
    // cycle t0(c) + 8 of a sample c that began after reset
    if (cycle % SAMPLE_CYCLES != 0 || reset_end < 0 || cycle - SAMPLE_CYCLES < reset_end) return;
    sample = sample_now - 1;
    if (!sync_slew_valid) return;
    // a stale channel discards it, whatever else its sample holds
    if (trk_stale[sync_slew_channel]) begin
      expected_ready[cycle+1] = 1;
      sync_void_stale++;
      if (fw_command_in.exists(sample)) sync_void_with_command++;
      return;
    end
    if (fw_command_in.exists(sample)) begin
      sync_deferred++;
      return;
    end
    // a firmware SLEW pending in the engine, or sent in the previous sample, holds it
    if (int'(sync_slew_channel) < CHANNELS) begin
      if (ch_state[4*sync_slew_channel+2] || fw_slew_sample[sync_slew_channel] == sample - 1) begin
        sync_held++;
        return;
      end
    end
    expected_ready[cycle+1] = 1;
    if (request_since <= cycle - SAMPLE_CYCLES) sync_same_sample++;
    if (int'(sync_slew_channel) >= CHANNELS) begin
      sync_absent++;
      return;
    end
    command = page_command(int'(sync_slew_channel));
    command.op = 3'd3;
    command.index = SAMPLE_BASE + 64'(sample);
    command.slew = {sync_slew_chips, 32'd0};
    if (expected_cmd.exists(cycle + 1)) fail("model: two commands in one cycle");
    expected_cmd[cycle+1] = command;
    sync_sent++;
  endtask

  task automatic check_outputs();
    command_t want;
    bit ready_want;
    ready_want = expected_ready.exists(cycle);
    if (sync_slew_ready !== ready_want)
      fail($sformatf("sync_slew_ready %0b, model %0b", sync_slew_ready, ready_want));
    if (sync_slew_ready && !sync_slew_valid) fail("ready without a request");
    if (!expected_cmd.exists(cycle)) begin
      if (cmd_valid !== 1'b0) fail($sformatf("command on channel %0d with none due", cmd_channel));
      return;
    end
    want = expected_cmd[cycle];
    if (cmd_valid !== 1'b1) begin
      fail($sformatf("command %0d on channel %0d missing", want.op, want.channel));
      return;
    end
    if (cmd_channel !== want.channel || cmd_op !== want.op || cmd_index !== want.index)
      fail($sformatf(
           "command channel %0d op %0d index %0d, model %0d %0d %0d",
           cmd_channel,
           cmd_op,
           cmd_index,
           want.channel,
           want.op,
           want.index
           ));
    if (cmd_start_index !== want.start_index || cmd_code_phase !== want.code_phase ||
        cmd_carr_phase !== want.carr_phase || cmd_code_rate !== want.code_rate ||
        cmd_carr_rate !== want.carr_rate || cmd_mode !== want.mode)
      fail($sformatf("command on channel %0d: operands differ from the page", want.channel));
    if (cmd_slew !== want.slew)
      fail($sformatf("command on channel %0d: slew %h, model %h", want.channel, cmd_slew, want.slew
           ));
  endtask

  // ------------------------------------------------------------------
  // model of the ACQ_CMD hold, written from registers.rst
  typedef struct {
    longint     cycle;
    logic [1:0] response;
  } response_t;

  bit acq_checks;
  bit acq_executing;
  bit acq_waited;
  int acq_address;
  logic [31:0] acq_data;
  logic [3:0] acq_strobe;
  logic [63:0] acq_index;
  bit acq_hold_before;
  bit pulse_due;
  bit capture_due;
  logic [63:0] index_due;
  logic [63:0] model_capture;
  logic [2:0] model_dwells;
  logic [17:0] model_search;
  logic [31:0] model_centre;
  response_t responses[$];
  longint writes_issued;
  longint writes_answered;
  longint writes_held;
  longint held_cycles;
  longint longest_wait;
  longint held_index_moved;
  longint acq_pulses;
  longint reads_while_held;
  longint wait_start;

  function automatic logic [1:0] write_response(input int address, input logic [31:0] data,
                                                input logic [3:0] strobe);
    int offset;
    if (strobe != 4'hf) return RESP_SLVERR;
    if (address == ADDR_ACQ_CMD) return data[1:0] == 2'b11 ? RESP_SLVERR : RESP_OKAY;
    if (address == ADDR_ACQ_UNMAPPED) return RESP_SLVERR;
    if (address >= PAGE_BASE) begin
      offset = (address - PAGE_BASE) % PAGE_STRIDE;
      if (offset == OFF_CMD && $countones(data[3:0]) > 1) return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  task automatic acq_write_paired(input logic [16:0] address, input logic [31:0] data,
                                  input logic [3:0] strobe);
    acq_executing = 1;
    acq_waited = 0;
    acq_address = int'(address);
    acq_data = data;
    acq_strobe = strobe;
    acq_index = sample_index;
  endtask

  // the write performed at the end of this cycle
  task automatic acq_perform();
    if (acq_checks)
      responses.push_back('{cycle + 1, write_response(acq_address, acq_data, acq_strobe)});
    acq_executing = 0;
    if (acq_waited) begin
      writes_held++;
      if (cycle - wait_start > longest_wait) longest_wait = cycle - wait_start;
      if (sample_index != acq_index) held_index_moved++;
    end
    if (acq_strobe != 4'hf) return;
    case (acq_address)
      ADDR_ACQ_CMD:
      if (acq_data[1:0] == 2'b01 || acq_data[1:0] == 2'b10) begin
        pulse_due = 1;
        capture_due = acq_data[0];
        index_due = acq_waited ? sample_index : acq_index;
      end
      ADDR_ACQ_CAPTURE_LO: model_capture[31:0] = acq_data;
      ADDR_ACQ_CAPTURE_HI: model_capture[63:32] = acq_data;
      ADDR_ACQ_CAPTURE_DWELLS: model_dwells = acq_data[2:0];
      ADDR_ACQ_SEARCH: model_search = acq_data[17:0];
      ADDR_ACQ_CENTRE: model_centre = acq_data;
      default: ;
    endcase
  endtask

  task automatic acq_step();
    response_t head;

    // acquisition command pulses of the cycle that ended
    if (acq_hold_before && (capture_start || search_start))
      fail("acquisition command pulse after a cycle with acq_cmd_hold high");
    if (capture_start !== (pulse_due && capture_due) ||
        search_start !== (pulse_due && !capture_due))
      fail($sformatf("capture_start %b search_start %b, model %b %b", capture_start, search_start,
                     pulse_due && capture_due, pulse_due && !capture_due));
    else if (pulse_due) begin
      acq_pulses++;
      if (acq_cmd_index !== index_due)
        fail($sformatf("acq_cmd_index %0d, model %0d", acq_cmd_index, index_due));
      if (capture_index !== model_capture || capture_dwells !== model_dwells)
        fail("capture operands differ from the registers");
      if ({search_bpsk, search_two_codes, search_slot_b, search_slot_a} !== model_search ||
          search_centre !== model_centre)
        fail("search operands differ from the registers");
    end
    pulse_due = 0;

    // write responses in order, each in the cycle after the write is performed
    if (acq_checks) begin
      if (bvalid === 1'b1 && bready) begin
        if (responses.size() == 0) fail("write response with none due");
        else begin
          head = responses.pop_front();
          if (head.cycle != cycle)
            fail($sformatf("write response in cycle %0d, model %0d", cycle, head.cycle));
          if (bresp !== head.response)
            fail($sformatf("write response %0d, model %0d", bresp, head.response));
          writes_answered++;
        end
      end else if (responses.size() != 0 && responses[0].cycle <= cycle)
        fail($sformatf("write response due in cycle %0d missing", responses[0].cycle));
      if (acq_executing && (awready !== 1'b0 || wready !== 1'b0))
        fail("write channel ready while a write is in progress");
    end

    // the execute stage: ACQ_CMD waits while acq_cmd_hold is high
    if (acq_executing) begin
      if (acq_address == ADDR_ACQ_CMD && acq_cmd_hold) begin
        if (!acq_waited) wait_start = cycle;
        acq_waited = 1;
        held_cycles++;
      end else acq_perform();
    end
    acq_hold_before = acq_cmd_hold;
  endtask

  // acq_cmd_hold in random stretches
  bit hold_running;
  int hold_left;

  task automatic drive_hold();
    if (hold_left > 0) begin
      hold_left--;
      return;
    end
    if (acq_cmd_hold) begin
      acq_cmd_hold <= 1'b0;
      hold_left = $urandom_range(12, 0);
    end else begin
      acq_cmd_hold <= 1'b1;
      hold_left = chance(20) ? $urandom_range(60, 10) : $urandom_range(9, 0);
    end
  endtask

  // ------------------------------------------------------------------
  // the clocked model
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      aw_seen = 0;
      w_seen  = 0;
    end else begin
      if (reset_end < 0) reset_end = cycle;
      // outputs in the cycle that just ended
      check_outputs();
      acq_step();
      expected_cmd.delete(cycle);
      expected_ready.delete(cycle);
      loop_step();
      engine_answer();
      drive_applied();

      // decisions of this cycle, before the write performed at its end
      sync_decision();
      if (sync_slew_valid && sync_slew_ready) begin
        request_up = 0;
        sync_slew_valid <= 1'b0;
      end
      begin
        bit aw_now;
        bit w_now;
        aw_now = awvalid && awready;
        w_now  = wvalid && wready;
        if (aw_now) aw_seen_addr = awaddr;
        if (w_now) begin
          w_seen_data = wdata;
          w_seen_strb = wstrb;
        end
        if ((aw_now || aw_seen) && (w_now || w_seen)) begin
          if (pending_write) begin
            page[pending_channel][pending_offset] = pending_data;
            pending_write = 0;
          end
          write_handshake(aw_seen_addr, w_seen_data, w_seen_strb);
          acq_write_paired(aw_seen_addr, w_seen_data, w_seen_strb);
          aw_seen = 0;
          w_seen  = 0;
        end else begin
          if (pending_write) begin
            page[pending_channel][pending_offset] = pending_data;
            pending_write = 0;
          end
          aw_seen = aw_seen || aw_now;
          w_seen  = w_seen || w_now;
        end
      end

      if (hold_running) drive_hold();
      drive_scheduled();

      // engine SLEW_PENDING and dm_trk stale bits
      if (chance(state_pct)) ch_state[4*$urandom_range(CHANNELS-1, 0)+2] <= $urandom_range(1, 0);
      if (chance(stale_pct)) trk_stale[$urandom_range(PAGES-1, 0)] <= chance(30);

      // a new request, held until it is taken
      if (!request_up && (force_request || chance(request_pct))) begin
        request_up = 1;
        request_since = cycle + 1;
        sync_slew_valid <= 1'b1;
        sync_slew_channel <= force_request ? force_channel : chance(
            80
        ) ? 5'($urandom_range(
            CHANNELS - 1, 0
        )) : 5'($urandom());
        force_request = 0;
        sync_slew_chips <= chance(
            50
        ) ? 32'($urandom_range(
            8, 1
        ) * 4092) : -32'($urandom_range(
            8, 1
        ) * 1023);
      end
    end

    // sample bus, eight cycles a sample
    if ((cycle + 1) % SAMPLE_CYCLES == 0) begin
      sample_valid <= 1'b1;
      sample_index <= SAMPLE_BASE + 64'((cycle + 1) / SAMPLE_CYCLES);
      sample_now = (cycle + 1) / SAMPLE_CYCLES;
    end else begin
      sample_valid <= 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // host
  task automatic host_write(input int address, input logic [31:0] data, input logic [3:0] strobe,
                            output logic [1:0] response);
    writes_issued++;
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= 17'(address);
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= strobe;
    do begin
      @(posedge clk);
      if (awvalid && awready) awvalid <= 1'b0;
      if (wvalid && wready) wvalid <= 1'b0;
    end while ((awvalid && !awready) || (wvalid && !wready));
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    response = bresp;
    bready <= 1'b0;
  endtask

  task automatic host_read(input int address, output logic [31:0] data,
                           output logic [1:0] response);
    @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= 17'(address);
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    response = rresp;
    rready <= 1'b0;
  endtask

  task automatic expect_read(input int address, input logic [31:0] want, input string name);
    logic [31:0] data;
    logic [ 1:0] response;
    host_read(address, data, response);
    if (response !== RESP_OKAY) fail($sformatf("%s: response %0d", name, response));
    if (data !== want) fail($sformatf("%s: read %h, model %h", name, data, want));
  endtask

  task automatic gap();
    repeat ($urandom_range(gap_max, 0)) @(posedge clk);
  endtask

  // random page writes and commands on every channel, with sync requests
  task automatic command_traffic();
    logic [1:0] response;
    logic [31:0] data;
    int channel;
    int address;
    for (int n = 0; n < accesses; n++) begin
      channel = $urandom_range(PAGES - 1, 0);
      if (chance(35)) begin
        address = PAGE_BASE + PAGE_STRIDE * channel + OFF_CMD;
        case ($urandom_range(
            9, 0
        ))
          0: data = 32'd0;
          1: data = 32'h5;
          2: data = 32'hc;
          default: data = 32'd1 << $urandom_range(3, 0);
        endcase
      end else begin
        address = PAGE_BASE + PAGE_STRIDE * channel + OPERAND_OFFSETS[$urandom_range(11, 0)];
        data = $urandom();
      end
      host_write(address, data, 4'hf, response);
      gap();
    end
  endtask

  // the new global, time and channel status registers
  task automatic register_checks();
    logic [1:0] response;
    logic [31:0] data;
    int channel;

    data = $urandom();
    host_write(ADDR_SYNC_CFG, data, 4'hf, response);
    expect_read(ADDR_SYNC_CFG, data, "SYNC_CFG");
    if (sync_cfg !== data) fail("sync_cfg output");

    data = $urandom();
    host_write(ADDR_PPS_PERIOD_FRAC, data, 4'hf, response);
    expect_read(ADDR_PPS_PERIOD_FRAC, data, "PPS_PERIOD_FRAC");
    if (pps_period_frac !== data) fail("pps_period_frac output");

    tm_missed <= 8'($urandom_range(255, 1));
    repeat (2) @(posedge clk);
    expect_read(ADDR_TM_STATUS, {8'd0, tm_missed, 16'd0}, "TM_STATUS");

    for (int k = 0; k < 8; k++) begin
      bj_status <= {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      sync_status <= {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      repeat (2) @(posedge clk);
      channel = $urandom_range(PAGES - 1, 0);
      expect_read(PAGE_BASE + PAGE_STRIDE * channel + OFF_BJ_STATUS,
                  channel < CHANNELS ? {16'd0, bj_status[16*channel+:16]} : 32'd0, $sformatf(
                  "CH_BJ_STATUS %0d", channel));
      expect_read(PAGE_BASE + PAGE_STRIDE * channel + OFF_SYNC_STATUS,
                  channel < CHANNELS ? {16'd0, sync_status[16*channel+:16]} : 32'd0, $sformatf(
                  "CH_SYNC_STATUS %0d", channel));
    end
    for (int k = 0; k < 4; k++) begin
      channel = $urandom_range(CHANNELS - 1, 0);
      data = $urandom();
      host_write(PAGE_BASE + PAGE_STRIDE * channel + OFF_MODE, data, 4'hf, response);
      expect_read(PAGE_BASE + PAGE_STRIDE * channel + OFF_MODE, data & 32'h013fffff, $sformatf(
                  "CH_MODE %0d", channel));
    end

    // interrupt bits 18 to 20, with bit 21 enabled as well and bit 22 not yet
    // defined; mode ifm raises bit 21
    host_write(ADDR_IRQ_ENABLE, 32'hffffffff, 4'hf, response);
    expect_read(ADDR_IRQ_ENABLE, 32'h007fffff, "IRQ_ENABLE");
    for (int bit_number = 18; bit_number <= 20; bit_number++) begin
      @(posedge clk);
      bj_irq_jump <= bit_number == 18;
      bj_irq_fail <= bit_number == 19;
      sync_irq <= bit_number == 20;
      @(posedge clk);
      bj_irq_jump <= 1'b0;
      bj_irq_fail <= 1'b0;
      sync_irq <= 1'b0;
      repeat (3) @(posedge clk);
      if (irq !== 1'b1) fail($sformatf("irq low with IRQ_STATUS bit %0d set", bit_number));
      expect_read(ADDR_IRQ_STATUS, 32'd1 << bit_number, $sformatf("IRQ_STATUS %0d", bit_number));
      host_write(ADDR_IRQ_STATUS, 32'd1 << bit_number, 4'hf, response);
      expect_read(ADDR_IRQ_STATUS, 32'd0, "IRQ_STATUS cleared");
    end
    host_write(ADDR_IRQ_ENABLE, 32'd0, 4'hf, response);
  endtask

  // directed requests
  task automatic raise_request(input int channel);
    force_channel = 5'(channel);
    force_request = 1;
    do @(posedge clk); while (!request_up);
  endtask

  task automatic wait_request_taken(input int limit, input string name);
    int cycles;
    cycles = 0;
    while (request_up) begin
      @(posedge clk);
      if (++cycles > limit) begin
        fail({name, ": the request was never taken"});
        return;
      end
    end
  endtask

  task automatic write_command(input int channel, input logic [31:0] bits);
    logic [1:0] response;
    host_write(PAGE_BASE + PAGE_STRIDE * channel + OFF_CMD, bits, 4'hf, response);
  endtask

  // firmware writes to another channel in every sample keep a request waiting
  task automatic hold_with_writes(input int channel, input int samples);
    logic [1:0] response;
    for (int n = 0; n < samples; n++)
      host_write(PAGE_BASE + PAGE_STRIDE * channel + OFF_CMD, 32'h8, 4'hf, response);
  endtask

  // ACQ_CMD writes among other writes while acq_cmd_hold comes and goes
  localparam int ACQ_OPERANDS[6] = '{
      ADDR_ACQ_CAPTURE_LO,
      ADDR_ACQ_CAPTURE_HI,
      ADDR_ACQ_CAPTURE_DWELLS,
      ADDR_ACQ_SEARCH,
      ADDR_ACQ_CENTRE,
      ADDR_ACQ_UNMAPPED
  };

  task automatic hold_traffic();
    logic [1:0] response;
    logic [31:0] data;
    logic [3:0] strobe;
    int address;
    int channel;
    for (int n = 0; n < accesses; n++) begin
      strobe = chance(5) ? 4'($urandom_range(14, 0)) : 4'hf;
      channel = $urandom_range(CHANNELS - 1, 0);
      case ($urandom_range(9, 0))
        0, 1, 2, 3, 4: begin
          address = ADDR_ACQ_CMD;
          data = chance(10) ? 32'h3 : chance(10) ? 32'h0 : 32'd1 << $urandom_range(1, 0);
        end
        5, 6: begin
          address = ACQ_OPERANDS[$urandom_range(5, 0)];
          data = $urandom();
        end
        7: begin
          address = PAGE_BASE + PAGE_STRIDE * channel + OFF_CMD;
          data = chance(20) ? 32'h5 : 32'd1 << $urandom_range(3, 0);
        end
        default: begin
          address = PAGE_BASE + PAGE_STRIDE * channel + OPERAND_OFFSETS[$urandom_range(11, 0)];
          data = $urandom();
        end
      endcase

      // a register read is answered while ACQ_CMD waits
      if (address == ADDR_ACQ_CMD && chance(30)) begin
        fork
          host_write(address, data, strobe, response);
          begin
            repeat (3) @(posedge clk);
            expect_read(ADDR_ACQ_CAPTURE_LO, model_capture[31:0], "ACQ_CAPTURE_LO");
            if (acq_executing) reads_while_held++;
          end
        join
      end else begin
        host_write(address, data, strobe, response);
      end
      gap();
    end
  endtask

  task automatic restart_cases();
    longint voided;
    longint held;
    longint sent;

    // A request held across a START of its channel is still sent, because only
    // dm_trk knows whether the engine accepted the START.
    voided = sync_void_stale;
    sent = sync_sent;
    fork
      hold_with_writes(11, 6);
      raise_request(3);
    join
    if (!request_up) fail("directed request went out before the START");
    write_command(3, 32'h1);
    wait_request_taken(400, "request across a START");
    if (sync_void_stale != voided || sync_sent != sent + 1)
      fail("a request across a START with its channel not stale was not sent");

    // a request whose channel turns stale while firmware commands fill every
    // sample is discarded at once
    voided = sync_void_stale;
    sent = sync_sent;
    fork
      hold_with_writes(11, 8);
      begin
        raise_request(4);
        repeat (2 * SAMPLE_CYCLES) @(posedge clk);
        trk_stale[4] <= 1'b1;
      end
    join_any
    wait_request_taken(4 * SAMPLE_CYCLES, "request turning stale among firmware commands");
    wait fork;
    trk_stale[4] <= 1'b0;
    if (sync_void_stale != voided + 1 || sync_sent != sent)
      fail("a request on a channel turning stale was not discarded");

    // a request while the engine holds a firmware SLEW of the channel
    held = sync_held;
    sent = sync_sent;
    ch_state[4*5+2] <= 1'b1;
    raise_request(5);
    repeat (10 * SAMPLE_CYCLES) @(posedge clk);
    if (!request_up || sync_held < held + 5) fail("request not held by SLEW_PENDING");
    ch_state[4*5+2] <= 1'b0;
    wait_request_taken(400, "request after SLEW_PENDING");
    if (sync_sent != sent + 1) fail("request after SLEW_PENDING was not sent");

    // a request right after a firmware SLEW, before the engine shows it pending
    held = sync_held;
    sent = sync_sent;
    write_command(6, 32'h4);
    raise_request(6);
    wait_request_taken(400, "request after a firmware SLEW");
    if (sync_held == held) fail("request not held after a firmware SLEW");
    if (sync_sent != sent + 1) fail("request after a firmware SLEW was not sent");

    // a request for a channel that dm_trk still holds stale
    voided = sync_void_stale;
    trk_stale[7] <= 1'b1;
    raise_request(7);
    wait_request_taken(400, "request on a stale channel");
    trk_stale[7] <= 1'b0;
    if (sync_void_stale != voided + 1) fail("request on a stale channel was not discarded");
  endtask

  function automatic loop_set_t written_set(input logic [31:0] mode_word, input logic [15:0] bj,
                                           input logic [31:0] loop_first);
    loop_set_t set;
    set = '0;
    set.loop[0] = loop_first & 32'h0fff077f;
    set.bj = bj;
    set.bj_enable = mode_word[24];
    set.pilot = mode_word[1:0];
    set.sec = mode_word[21:20];
    return set;
  endfunction

  task automatic write_page(input int channel, input int offset, input logic [31:0] data);
    logic [1:0] response;
    host_write(PAGE_BASE + PAGE_STRIDE * channel + offset, data, 4'hf, response);
  endtask

  task automatic write_set(input int channel, input logic [31:0] mode_word, input logic [15:0] bj,
                           input logic [31:0] loop_first);
    write_page(channel, OFF_MODE, mode_word);
    write_page(channel, OFF_BJ, {16'd0, bj});
    write_page(channel, OFF_LOOP, loop_first);
  endtask

  task automatic write_start_index(input int channel, input logic [63:0] start);
    write_page(channel, OFF_START_LO, start[31:0]);
    write_page(channel, OFF_START_HI, start[63:32]);
  endtask

  task automatic expect_active(input int channel, input loop_set_t want, input string name);
    if (output_set(channel) !== want)
      fail($sformatf("%s: channel %0d active loop fields %h, expected %h", name, channel,
                     output_set(channel), want));
  endtask

  task automatic expect_apply_pending(input int channel, input bit want, input string name);
    logic [31:0] data;
    logic [ 1:0] response;
    host_read(PAGE_BASE + PAGE_STRIDE * channel + OFF_STATUS, data, response);
    if (data[6] !== want) fail($sformatf("%s: APPLY_PENDING %0b, expected %0b", name, data[6], want));
  endtask

  // A START refused as late leaves the running channel as it was: its active
  // loop fields and its pending set stay, and the pending set applies at the
  // later mode_applied. An accepted START makes its own set active in the
  // cycle after the engine's report and discards the pending set.
  task automatic refused_cases();
    localparam int CHANNEL = 9;
    localparam logic [31:0] MODE_A = 32'h0010_0001;
    localparam logic [31:0] MODE_B = 32'h0120_0002;
    localparam logic [31:0] MODE_C = 32'h0030_0003;
    loop_set_t set_a;
    loop_set_t set_b;
    loop_set_t set_c;
    longint taken;
    set_a = written_set(MODE_A, 16'h1111, 32'h0123_0456);
    set_b = written_set(MODE_B, 16'h2222, 32'h0abc_0321);
    set_c = written_set(MODE_C, 16'h3333, 32'h0fff_077f);

    // run with set A
    write_set(CHANNEL, MODE_A, 16'h1111, 32'h0123_0456);
    write_start_index(CHANNEL, SAMPLE_BASE + 64'(sample_now) + 64'd5000);
    taken = starts_taken;
    write_command(CHANNEL, 32'h1);
    repeat (4) @(posedge clk);
    if (starts_taken != taken + 1) fail("the first START was not accepted");
    expect_active(CHANNEL, set_a, "accepted START");

    // set B pending, then set C in the shadow and a START that is late
    write_set(CHANNEL, MODE_B, 16'h2222, 32'h0abc_0321);
    write_command(CHANNEL, 32'h8);
    write_set(CHANNEL, MODE_C, 16'h3333, 32'h0fff_077f);
    write_start_index(CHANNEL, SAMPLE_BASE + 64'(sample_now));
    taken = starts_refused;
    write_command(CHANNEL, 32'h1);
    repeat (30) @(posedge clk);
    if (starts_refused != taken + 1) fail("the late START was not refused");
    expect_active(CHANNEL, set_a, "refused START");
    expect_apply_pending(CHANNEL, 1, "refused START");

    // the engine applies the MODE it kept
    force_applied = 1;
    force_applied_channel = CHANNEL;
    repeat (4) @(posedge clk);
    expect_active(CHANNEL, set_b, "mode_applied after a refused START");
    expect_apply_pending(CHANNEL, 0, "mode_applied after a refused START");

    // set C pending, then an accepted START of set C with B changed in the
    // shadow: the START's set is active exactly from the fourth cycle after
    // its handshake cycle, and a later pulse changes nothing
    write_command(CHANNEL, 32'h8);
    write_start_index(CHANNEL, SAMPLE_BASE + 64'(sample_now) + 64'd5000);
    fork
      write_command(CHANNEL, 32'h1);
      begin
        do @(posedge clk); while (!(awvalid && awready && wvalid && wready));
        repeat (3) @(posedge clk);
        expect_active(CHANNEL, set_b, "START before its report");
        @(posedge clk);
        expect_active(CHANNEL, set_c, "START after its report");
      end
    join
    expect_apply_pending(CHANNEL, 0, "accepted START");
    force_applied = 1;
    force_applied_channel = CHANNEL;
    repeat (4) @(posedge clk);
    expect_active(CHANNEL, set_c, "mode_applied after an accepted START");
    if (applied_taken != 1) fail($sformatf("%0d pulses taken, expected 1", applied_taken));
  endtask

  // A mode_applied pulse in the 16 cycles from the MODE of an APPLY on the bus
  // makes the set that the APPLY replaced active and leaves the new set
  // pending. A further APPLY in the window keeps the set from before the
  // first, and an accepted START or the end of the window drops it.
  task automatic apply_with_pulses(input int channel, input int offsets[$]);
    pulse_channel = channel;
    pulse_offsets = offsets;
    write_command(channel, 32'h8);
  endtask

  task automatic take_pending(input int channel, input loop_set_t want, input string name);
    force_applied = 1;
    force_applied_channel = channel;
    repeat (4) @(posedge clk);
    expect_active(channel, want, name);
    expect_apply_pending(channel, 0, name);
  endtask

  task automatic replaced_cases();
    localparam int CHANNEL = 10;
    localparam logic [31:0] MODE_X = 32'h0000_0001;
    localparam logic [31:0] MODE_A = 32'h0110_0002;
    localparam logic [31:0] MODE_B = 32'h0020_0003;
    loop_set_t set_x;
    loop_set_t set_a;
    loop_set_t set_b;
    loop_set_t set_c;
    longint first;
    string name;
    set_x = written_set(MODE_X, 16'h0101, 32'h0000_0000);
    set_a = written_set(MODE_A, 16'haaaa, 32'h0800_0001);
    set_b = written_set(MODE_B, 16'hbbbb, 32'h0000_0002);
    set_c = written_set(MODE_B, 16'hbbbb, 32'h0fff_077f);

    // run with set X
    write_set(CHANNEL, MODE_X, 16'h0101, 32'h0000_0000);
    write_start_index(CHANNEL, SAMPLE_BASE + 64'(sample_now) + 64'd5000);
    write_command(CHANNEL, 32'h1);
    repeat (4) @(posedge clk);
    expect_active(CHANNEL, set_x, "accepted START");

    // A pending, then B applied with a pulse in each cycle around the window
    for (int k = 1; k <= 18; k++) begin
      name = $sformatf("pulse %0d cycles after the handshake", k);
      write_set(CHANNEL, MODE_A, 16'haaaa, 32'h0800_0001);
      write_command(CHANNEL, 32'h8);
      repeat (20) @(posedge clk);
      write_set(CHANNEL, MODE_B, 16'hbbbb, 32'h0000_0002);
      apply_with_pulses(CHANNEL, '{k});
      repeat (20) @(posedge clk);
      if (k <= 17) begin
        expect_active(CHANNEL, set_a, name);
        expect_apply_pending(CHANNEL, 1, name);
        take_pending(CHANNEL, set_b, {name, ", later pulse"});
      end else begin
        expect_active(CHANNEL, set_b, name);
        expect_apply_pending(CHANNEL, 0, name);
      end
    end

    // a second pulse in the window finds no replaced set
    write_set(CHANNEL, MODE_A, 16'haaaa, 32'h0800_0001);
    write_command(CHANNEL, 32'h8);
    repeat (20) @(posedge clk);
    write_set(CHANNEL, MODE_B, 16'hbbbb, 32'h0000_0002);
    apply_with_pulses(CHANNEL, '{3, 9});
    repeat (20) @(posedge clk);
    expect_active(CHANNEL, set_a, "two pulses in the window");
    expect_apply_pending(CHANNEL, 1, "two pulses in the window");
    take_pending(CHANNEL, set_b, "two pulses in the window, later pulse");

    // a third APPLY keeps A, and its own window extends the hold
    write_set(CHANNEL, MODE_A, 16'haaaa, 32'h0800_0001);
    write_command(CHANNEL, 32'h8);
    repeat (20) @(posedge clk);
    write_set(CHANNEL, MODE_B, 16'hbbbb, 32'h0000_0002);
    write_command(CHANNEL, 32'h8);
    first = command_cycle[CHANNEL];
    write_page(CHANNEL, OFF_LOOP, 32'h0fff_077f);
    apply_with_pulses(CHANNEL, '{17});
    if (command_cycle[CHANNEL] - first > 15) fail("the third APPLY fell outside the window");
    repeat (20) @(posedge clk);
    expect_active(CHANNEL, set_a, "third APPLY");
    expect_apply_pending(CHANNEL, 1, "third APPLY");
    take_pending(CHANNEL, set_c, "third APPLY, later pulse");

    // the window ends with A never taken
    write_set(CHANNEL, MODE_A, 16'haaaa, 32'h0800_0001);
    write_command(CHANNEL, 32'h8);
    repeat (20) @(posedge clk);
    write_set(CHANNEL, MODE_B, 16'hbbbb, 32'h0000_0002);
    write_command(CHANNEL, 32'h8);
    repeat (20) @(posedge clk);
    expect_active(CHANNEL, set_c, "window without a pulse");
    take_pending(CHANNEL, set_b, "window without a pulse, later pulse");

    // an accepted START in the window drops A and the pending set
    write_set(CHANNEL, MODE_A, 16'haaaa, 32'h0800_0001);
    write_command(CHANNEL, 32'h8);
    repeat (20) @(posedge clk);
    write_set(CHANNEL, MODE_X, 16'h0101, 32'h0000_0000);
    write_start_index(CHANNEL, SAMPLE_BASE + 64'(sample_now) + 64'd5000);
    write_command(CHANNEL, 32'h8);
    first = command_cycle[CHANNEL];
    pulse_channel = CHANNEL;
    pulse_offsets = '{5};
    write_command(CHANNEL, 32'h1);
    if (command_cycle[CHANNEL] + 5 - first > 17) fail("the START pulse fell outside the window");
    repeat (20) @(posedge clk);
    expect_active(CHANNEL, set_x, "START in the window");
    expect_apply_pending(CHANNEL, 0, "START in the window");

    // nothing pending at the APPLY, so its window ignores the pulse
    write_set(CHANNEL, MODE_A, 16'haaaa, 32'h0800_0001);
    apply_with_pulses(CHANNEL, '{4});
    repeat (20) @(posedge clk);
    expect_active(CHANNEL, set_x, "nothing pending");
    expect_apply_pending(CHANNEL, 1, "nothing pending");
    take_pending(CHANNEL, set_a, "nothing pending, later pulse");
    pulse_channel = -1;
  endtask

  // ------------------------------------------------------------------
  // mitigation registers, written from registers.rst and the settings layout
  // of dm_ifm_defs.vh
  logic [31:0] ifm_shadow[IFM_SETTINGS];
  logic [`DM_IFM_CFG_W-1:0] ifm_pending_want;
  int ifm_applies;
  int ifm_restarts;
  int ifm_status_reads;
  localparam int STATUS_WORDS = (`DM_IFM_STATUS_W + 31) / 32;

  function automatic logic [`DM_IFM_CFG_W-1:0] ifm_set(input logic [31:0] words[IFM_SETTINGS]);
    return {
      words[5],
      words[4],
      words[8][21:0],
      words[7][21:0],
      words[6][28:24],
      words[6][21:16],
      words[6][11:0],
      words[3][23:16],
      words[3][15:8],
      words[3][7:0],
      words[2][25:16],
      words[2][9:0],
      words[1][31:28],
      words[1][27:20],
      words[1][11:0],
      words[0][7:0]
    };
  endfunction

  task automatic ifm_write_settings();
    logic [1:0] response;
    int k;
    k = $urandom_range(IFM_SETTINGS - 1, 0);
    ifm_shadow[k] = $urandom() & IFM_MASK[k];
    host_write(IFM_ADDRESS[k], ifm_shadow[k] | ($urandom() & ~IFM_MASK[k]), 4'hf, response);
    if (response !== RESP_OKAY) fail($sformatf("write of %h answered %0d", IFM_ADDRESS[k], response));
  endtask

  // a write of IFM_CTRL whose handshake cycle is h, with cfg_taken raised in
  // cycle h + taken_at (0 for none); returns after cycle h + 5
  task automatic ifm_ctrl_write(input logic [31:0] data, input int taken_at,
                                output logic [1:0] restart_seen[5]);
    logic [1:0] response;
    fork
      host_write(ADDR_IFM_CTRL, data, 4'hf, response);
      begin
        do @(posedge clk); while (!(awvalid && awready && wvalid && wready));
        for (int k = 1; k <= 4; k++) begin
          cfg_taken <= (k == taken_at);
          @(posedge clk);
          restart_seen[k] = notch_restart;
        end
        cfg_taken <= 1'b0;
        @(posedge clk);
      end
    join
    if (response !== RESP_OKAY) fail($sformatf("IFM_CTRL write answered %0d", response));
  endtask

  task automatic ifm_expect_pending(input bit valid, input string name);
    if (cfg_pending_valid !== valid)
      fail($sformatf("%s: cfg_pending_valid %b, model %b", name, cfg_pending_valid, valid));
    if (cfg_pending !== ifm_pending_want)
      fail($sformatf("%s: cfg_pending %h, model %h", name, cfg_pending, ifm_pending_want));
    expect_read(ADDR_IFM_CTRL, {23'd0, valid, 8'd0}, {name, ": IFM_CTRL"});
  endtask

  task automatic ifm_cases();
    logic [1:0] response;
    logic [31:0] data;
    logic [1:0] restart_seen[5];
    logic [1:0] restart_bits;
    logic [`DM_IFM_CFG_W-1:0] older;
    logic [32*STATUS_WORDS-1:0] status_words;
    bit stays;

    ifm_applies = 0;
    ifm_restarts = 0;
    ifm_status_reads = 0;

    // reset values, which are also the pending set
    for (int k = 0; k < IFM_SETTINGS; k++) begin
      ifm_shadow[k] = IFM_RESET[k];
      expect_read(IFM_ADDRESS[k], IFM_RESET[k], $sformatf("reset value of %h", IFM_ADDRESS[k]));
    end
    ifm_pending_want = ifm_set(ifm_shadow);
    if (ifm_pending_want !== `DM_IFM_CFG_RESET) fail("register reset values differ from DM_IFM_CFG_RESET");
    ifm_expect_pending(0, "after reset");
    for (int k = 0; k < 6; k++) begin
      host_write(IFM_UNUSED[k], 32'hffffffff, 4'hf, response);
      if (response !== RESP_OKAY)
        fail($sformatf("unused %h: write answered %0d", IFM_UNUSED[k], response));
      expect_read(IFM_UNUSED[k], 32'd0, $sformatf("unused %h", IFM_UNUSED[k]));
    end

    // shadow writes change neither the pending set nor its valid level
    for (int n = 0; n < 40; n++) ifm_write_settings();
    for (int k = 0; k < IFM_SETTINGS; k++)
      expect_read(IFM_ADDRESS[k], ifm_shadow[k], $sformatf("shadow %h", IFM_ADDRESS[k]));
    ifm_expect_pending(0, "shadow writes");

    // APPLY, then a take well after it
    ifm_ctrl_write(32'h1, 0, restart_seen);
    ifm_pending_want = ifm_set(ifm_shadow);
    ifm_expect_pending(1, "APPLY");
    for (int n = 0; n < 5; n++) ifm_write_settings();
    ifm_expect_pending(1, "shadow writes while pending");
    @(posedge clk);
    cfg_taken <= 1'b1;
    @(posedge clk);
    cfg_taken <= 1'b0;
    @(posedge clk);
    ifm_expect_pending(0, "taken");
    ifm_applies++;

    // a second APPLY around the take of the first: dm_ifm takes the pending
    // set in the cycle before cfg_taken, and the APPLY is performed in cycle
    // h + 1, so with cfg_taken in h + 1 or h + 2 the new set stays pending
    for (int taken_at = 1; taken_at <= 4; taken_at++) begin
      ifm_ctrl_write(32'h1, 0, restart_seen);
      ifm_pending_want = ifm_set(ifm_shadow);
      older = ifm_pending_want;
      for (int n = 0; n < 3; n++) ifm_write_settings();
      ifm_ctrl_write(32'h1, taken_at, restart_seen);
      ifm_pending_want = ifm_set(ifm_shadow);
      if (ifm_pending_want == older) fail("model: the second set equals the first");
      stays = (taken_at <= 2);
      ifm_expect_pending(stays, $sformatf("APPLY with cfg_taken in h + %0d", taken_at));
      if (stays) begin
        @(posedge clk);
        cfg_taken <= 1'b1;
        @(posedge clk);
        cfg_taken <= 1'b0;
        @(posedge clk);
        ifm_expect_pending(0, "second set taken");
      end
      ifm_applies += 2;
    end

    // restart pulses two cycles after the handshake cycle, with or without APPLY
    for (int n = 0; n < 6; n++) begin
      restart_bits = 2'(n % 3 + 1);
      data = {29'd0, restart_bits, n >= 3};
      ifm_ctrl_write(data, 0, restart_seen);
      for (int k = 1; k <= 4; k++) begin
        if (restart_seen[k] !== (k == 2 ? restart_bits : 2'd0))
          fail($sformatf("notch_restart %b in cycle h + %0d after IFM_CTRL %h", restart_seen[k], k,
                         data));
      end
      ifm_restarts++;
      if (n >= 3) begin
        ifm_pending_want = ifm_set(ifm_shadow);
        ifm_expect_pending(1, "APPLY with a restart");
        @(posedge clk);
        cfg_taken <= 1'b1;
        @(posedge clk);
        cfg_taken <= 1'b0;
        @(posedge clk);
        ifm_expect_pending(0, "taken after a restart");
        ifm_applies++;
      end
    end

    // status registers from the status bus
    for (int n = 0; n < 5; n++) begin
      for (int w = 0; w < STATUS_WORDS; w++) status_words[32*w+:32] = $urandom();
      ifm_status <= status_words[`DM_IFM_STATUS_W-1:0];
      @(posedge clk);
      expect_read(ADDR_IFM_STATUS, {
                  7'd0,
                  ifm_status[`DM_IFM_STATUS_IN_FLIGHT],
                  6'd0,
                  ifm_status[`DM_IFM_STATUS_EVENTS],
                  ifm_status[`DM_IFM_STATUS_RECORD],
                  6'd0,
                  ifm_status[`DM_IFM_STATUS_SOURCE],
                  3'd0,
                  ifm_status[`DM_IFM_STATUS_INSERT2],
                  ifm_status[`DM_IFM_STATUS_DETECT2],
                  ifm_status[`DM_IFM_STATUS_INSERT1],
                  ifm_status[`DM_IFM_STATUS_DETECT1],
                  ifm_status[`DM_IFM_STATUS_OVERLOAD]
                  }, "IFM_STATUS");
      expect_read(ADDR_IFM_GAIN_NOW, {20'd0, ifm_status[`DM_IFM_STATUS_GAIN]}, "IFM_GAIN_NOW");
      expect_read(ADDR_IFM_FREQ, {ifm_status[`DM_IFM_STATUS_FREQ2], ifm_status[`DM_IFM_STATUS_FREQ1]},
                  "IFM_FREQ");
      expect_read(ADDR_IFM_RATIO, {
                  ifm_status[`DM_IFM_STATUS_RATIO2], ifm_status[`DM_IFM_STATUS_RATIO1]}, "IFM_RATIO");
      expect_read(ADDR_IFM_BLANKED, ifm_status[`DM_IFM_STATUS_BLANKED], "IFM_BLANKED");
      expect_read(ADDR_IFM_SATURATED, ifm_status[`DM_IFM_STATUS_SATURATED], "IFM_SATURATED");
      expect_read(ADDR_IFM_EVENTS_LOST, {16'd0, ifm_status[`DM_IFM_STATUS_LOST]},
                  "IFM_EVENTS_LOST");
      // status registers ignore writes and the settings are not disturbed
      host_write(ADDR_IFM_STATUS, $urandom(), 4'hf, response);
      if (response !== RESP_OKAY) fail($sformatf("IFM_STATUS write answered %0d", response));
      ifm_status_reads += 7;
    end
    for (int k = 0; k < IFM_SETTINGS; k++)
      expect_read(IFM_ADDRESS[k], ifm_shadow[k], $sformatf("shadow %h at the end", IFM_ADDRESS[k]));

    // interrupt bit 21 from irq_event
    expect_read(ADDR_IRQ_STATUS, 32'd0, "IRQ_STATUS before IFM");
    host_write(ADDR_IRQ_ENABLE, 32'd1 << `DM_IRQ_IFM, 4'hf, response);
    @(posedge clk);
    ifm_irq <= 1'b1;
    @(posedge clk);
    ifm_irq <= 1'b0;
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) fail("irq low with IRQ_STATUS.IFM set");
    expect_read(ADDR_IRQ_STATUS, 32'd1 << `DM_IRQ_IFM, "IRQ_STATUS.IFM");
    host_write(ADDR_IRQ_STATUS, 32'd1 << `DM_IRQ_IFM, 4'hf, response);
    expect_read(ADDR_IRQ_STATUS, 32'd0, "IRQ_STATUS.IFM cleared");
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq high after IRQ_STATUS.IFM was cleared");
    host_write(ADDR_IRQ_ENABLE, 32'd0, 4'hf, response);
  endtask

  initial begin
    mode = "random";
    void'($value$plusargs("mode=%s", mode));
    accesses = 3000;
    void'($value$plusargs("accesses=%d", accesses));
    cycle = 0;
    failures = 0;
    finished = 0;
    reset_end = -1;
    sample_now = 0;
    request_up = 0;
    pending_write = 0;
    rst_n = 1'b0;
    sample_valid = 1'b0;
    sample_index = '0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b0;
    bj_status = '0;
    sync_status = '0;
    bj_irq_jump = 1'b0;
    bj_irq_fail = 1'b0;
    sync_irq = 1'b0;
    ifm_irq = 1'b0;
    cfg_taken = 1'b0;
    ifm_status = '0;
    tm_missed = 8'd0;
    sync_slew_valid = 1'b0;
    sync_slew_channel = '0;
    sync_slew_chips = '0;
    trk_stale = '0;
    ch_state = '0;
    force_request = 0;
    state_pct = 1;
    stale_pct = 1;
    for (int c = 0; c < PAGES; c++) begin
      active_set[c] = '0;
      pending_set[c] = '0;
      start_set[c] = '0;
      replaced_set[c] = '0;
      apply_pending[c] = 0;
      replaced_held[c] = 0;
      guard_first[c] = -1;
      guard_last[c] = -1;
    end
    run_valid = '0;
    run_channel = '0;
    start_late_valid = '0;
    start_late_channel = '0;
    mode_applied_valid = '0;
    mode_applied_channel = '0;
    force_applied = 0;
    force_applied_channel = 0;
    pulse_channel = -1;
    applied_pct = 3;
    starts_taken = 0;
    starts_refused = 0;
    applied_taken = 0;
    applied_ignored = 0;
    applied_replaced = 0;
    for (int c = 0; c < PAGES; c++) fw_slew_sample[c] = -2;
    acq_cmd_hold = 1'b0;
    acq_checks = mode == "hold";
    hold_running = 0;
    hold_left = 0;
    acq_executing = 0;
    acq_hold_before = 0;
    pulse_due = 0;
    model_capture = '0;
    model_dwells = 3'd1;
    model_search = '0;
    model_centre = '0;

    case (mode)
      // firmware commands in most samples, so requests often wait
      "busy": begin
        request_pct = 20;
        gap_max = 2;
      end
      // sparse firmware traffic
      "random": begin
        request_pct = 5;
        gap_max = 12;
      end
      // requests across restarts, pending slews and stale channels
      "restart": begin
        request_pct = 0;
        gap_max = 0;
        state_pct = 0;
        stale_pct = 0;
      end
      // ACQ_CMD writes while acq_cmd_hold is raised in random stretches
      "hold": begin
        request_pct = 0;
        gap_max = 3;
        state_pct = 0;
        stale_pct = 0;
      end
      // mitigation registers, apply and restart pulses
      "ifm": begin
        request_pct = 0;
        gap_max = 0;
        state_pct = 0;
        stale_pct = 0;
      end
      // an APPLY whose guard window meets the pulse of the set it replaced
      "replaced": begin
        request_pct = 0;
        gap_max = 0;
        state_pct = 0;
        stale_pct = 0;
        applied_pct = 0;
      end
      // refused and accepted STARTs around a pending set
      "refused": begin
        request_pct = 0;
        gap_max = 0;
        state_pct = 0;
        stale_pct = 0;
        applied_pct = 0;
      end
      default: fail({"unknown mode ", mode});
    endcase

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    register_checks();
    if (mode == "restart") restart_cases();
    else if (mode == "refused") refused_cases();
    else if (mode == "replaced") replaced_cases();
    else if (mode == "ifm") ifm_cases();
    else if (mode == "hold") begin
      hold_running = 1;
      hold_traffic();
      hold_running = 0;
      acq_cmd_hold <= 1'b0;
    end else command_traffic();

    // let the last request go out
    request_pct = 0;
    while (request_up) begin
      @(posedge clk);
      if (cycle > WATCHDOG * 10) fail("watchdog: a sync request was never taken");
    end
    repeat (20) @(posedge clk);

    $display("firmware commands %0d, sync slews sent %0d, to absent pages %0d", fw_commands,
             sync_sent, sync_absent);
    $display("sync requests deferred by a firmware command %0d times, %0d held over a sample",
             sync_deferred, sync_same_sample);
    $display(
        "sync requests discarded on a stale channel %0d (%0d in a sample with a firmware command), held by a SLEW %0d",
        sync_void_stale, sync_void_with_command, sync_held);
    $display(
        "STARTs accepted %0d, refused %0d, mode_applied taken %0d, of a replaced set %0d, ignored in the guard %0d",
        starts_taken, starts_refused, applied_taken, applied_replaced, applied_ignored);
    if (mode == "hold") begin
      $display("writes %0d answered %0d, ACQ_CMD held %0d times for %0d cycles, at most %0d",
               writes_issued, writes_answered, writes_held, held_cycles, longest_wait);
      $display("acquisition pulses %0d, held commands with a later sample index %0d, reads %0d",
               acq_pulses, held_index_moved, reads_while_held);
      if (responses.size() != 0 || writes_answered != writes_issued)
        fail("a write was not answered");
      if (writes_held == 0 || held_index_moved == 0 || acq_pulses == 0 || reads_while_held == 0 ||
          longest_wait < 10)
        fail("an ACQ_CMD hold case was not reached");
    end else if (mode == "refused") begin
      if (starts_taken != 2 || starts_refused != 1) fail("a START case was not reached");
    end else if (mode == "replaced") begin
      if (applied_replaced != 18 || applied_ignored != 2 || starts_taken != 2)
        fail("a replaced-set case was not reached");
    end else if (mode == "ifm") begin
      $display("mitigation: %0d applies checked, %0d restart pulses, %0d status reads", ifm_applies,
               ifm_restarts, ifm_status_reads);
      if (ifm_applies < 8 || ifm_restarts < 3 || ifm_status_reads < 20)
        fail("a mitigation register case was not reached");
    end else begin
      if (mode != "restart" && (sync_sent == 0 || sync_absent == 0 || sync_deferred == 0))
        fail("a sync slew case was not reached");
      if (sync_void_stale == 0 || sync_held == 0 || (mode == "restart" && sync_void_with_command == 0))
        fail("a discarded or held sync slew case was not reached");
    end
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
