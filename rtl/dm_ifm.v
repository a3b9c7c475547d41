`include "dm_defs.vh"
`include "dm_ifm_defs.vh"

module dm_ifm #(
    parameter LINE_STAGES = 1024
) (
    input                             clk,
    input                             rst_n,
    input                             fe_sample_valid,
    input      [                 5:0] fe_sample_i,
    input      [                 5:0] fe_sample_q,
    input      [                63:0] fe_sample_index,
    input      [                 2:0] fe_slot,
    input                             fe_realign,
    output                            fe_exclude,
    input                             fe_agc_window_event,
    input      [                 4:0] fe_agc_window,
    input      [                 5:0] fe_agc_gain,
    input      [                21:0] fe_agc_count,
    input      [                 5:0] fe_dc_i,
    input      [                 5:0] fe_dc_q,
    input      [   `DM_IFM_CFG_W-1:0] cfg_pending,
    input                             cfg_pending_valid,
    output                            cfg_taken,
    input      [                63:0] epoch_index,
    input                             epoch_armed,
    input      [                 1:0] notch_restart,
    output reg                        sample_valid,
    output reg [                 5:0] sample_i,
    output reg [                 5:0] sample_q,
    output reg [                63:0] sample_index,
    output reg [                 2:0] slot,
    input                             latch_epoch,
    output     [                 6:0] rec_flags,
    output     [               383:0] rec_words,
    output                            m_evt_valid,
    input                             m_evt_ready,
    output     [                63:0] m_evt_data,
    output                            m_evt_last,
    output                            irq_event,
    output     [`DM_IFM_STATUS_W-1:0] status
);

  localparam CFG_W = `DM_IFM_CFG_W;
  localparam SEC_W = `DM_IFM_SEC_W;
  localparam SEC_FRAC = `DM_IFM_SEC_FRAC;
  localparam NOTCH_CFG_W = `DM_IFM_NOTCH_CFG_W;
  localparam LATENCY = LINE_STAGES + 8;
  localparam [31:0] INDEX_BACK = LATENCY - 1;
  localparam SIDE = 4;

  // time base
  reg seen_reg;
  reg step;
  wire run = seen_reg || fe_sample_valid;
  wire idle = !seen_reg && !fe_sample_valid;

  // settings in force per stage
  wire in_flight;
  // the stages after the input take their fields from their own copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] cfg_in;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9:0] blank_pre;
  wire [9:0] blank_post;
  wire [NOTCH_CFG_W-1:0] notch_cfg;
  wire [1:0] notch_mode;
  wire [1:0] gain_mode;
  wire [11:0] gain_manual;
  wire [5:0] gain_threshold;
  wire [4:0] gain_window;
  wire [21:0] gain_target;
  wire [21:0] gain_hyst;
  wire record;
  wire events;

  // blank register and the delays beside the sections
  reg blank_valid_reg;
  reg blank_flag_reg;
  reg blank_overload_reg;
  reg [5:0] blank_i_reg;
  reg [5:0] blank_q_reg;
  reg [SIDE-1:0] side_valid_reg;
  reg [SIDE-1:0] side_blanked_reg;
  reg [SIDE-1:0] side_overload_reg;
  reg [5:0] side_i_reg[0:SIDE-1];
  reg [5:0] side_q_reg[0:SIDE-1];
  reg [SEC_W-1:0] early_i_reg[0:1];
  reg [SEC_W-1:0] early_q_reg[0:1];
  reg [1:0] early_detect_reg;
  reg [15:0] early_freq_reg[0:1];
  reg [15:0] early_ratio_reg[0:1];
  reg [1:0] restart_hold_reg;

  // select register
  reg select_valid_reg;
  reg select_blanked_reg;
  reg select_overload_reg;
  reg select_detect1_reg;
  reg select_detect2_reg;
  reg [1:0] select_source_reg;
  reg [SEC_W-1:0] select_i_reg;
  reg [SEC_W-1:0] select_q_reg;
  reg [15:0] select_freq1_reg;
  reg [15:0] select_ratio1_reg;
  reg [15:0] select_freq2_reg;
  reg [15:0] select_ratio2_reg;

  // bus register flags and the sample before
  reg bus_started_reg;
  reg sample_valid_shown;
  reg [31:0] index_low_reg;
  reg index_borrow_reg;
  reg [31:0] index_high_reg;
  reg bus_blanked_reg;
  reg bus_overload_reg;
  reg bus_detect1_reg;
  reg bus_detect2_reg;
  reg [1:0] bus_source_reg;
  reg bus_saturated_reg;
  reg [11:0] bus_gain_reg;
  reg [15:0] bus_freq1_reg;
  reg [15:0] bus_ratio1_reg;
  reg [15:0] bus_freq2_reg;
  reg [15:0] bus_ratio2_reg;
  reg prev_blanked_reg;
  reg prev_overload_reg;
  reg prev_detect1_reg;
  reg prev_detect2_reg;
  reg [5:0] changed_reg;
  reg changed_valid_reg;
  reg latch_seen_reg;
  reg [31:0] blanked_total_reg;
  reg [31:0] saturated_total_reg;

  reg [1:0] source;
  reg [SEC_W-1:0] source_i;
  reg [SEC_W-1:0] source_q;

  wire latch = latch_epoch && !latch_seen_reg;
  wire bus_insert1 = (bus_source_reg != 2'd0);
  wire bus_insert2 = (bus_source_reg == 2'd2);

  wire hot;
  wire hot_overload;
  wire overload;
  wire blanked;
  wire line_valid;
  wire [5:0] line_i;
  wire [5:0] line_q;
  wire line_overload;
  wire tap;
  wire section1_valid;
  wire [SEC_W-1:0] section1_i;
  wire [SEC_W-1:0] section1_q;
  wire section1_blank;
  wire section1_detect;
  wire [15:0] section1_freq;
  wire [15:0] section1_ratio;
  // section 2's own valid and blank flags duplicate the side delay
  /* verilator lint_off UNUSEDSIGNAL */
  wire section2_valid;
  wire section2_blank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SEC_W-1:0] section2_i;
  wire [SEC_W-1:0] section2_q;
  wire section2_detect;
  wire [15:0] section2_freq;
  wire [15:0] section2_ratio;
  wire [5:0] gain_i;
  wire [5:0] gain_q;
  wire gain_saturated;
  wire [11:0] gain_used;
  wire [15:0] lost_count;
  wire [1:0] restart_now = step ? (restart_hold_reg | notch_restart) : 2'b00;

  integer k;

  // samples flowing
  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      seen_reg <= 1'b0;
    end else if (fe_sample_valid) begin
      seen_reg <= 1'b1;
    end
  end

  // the step enables every stage register, so it leaves a flop
  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      step <= 1'b0;
    end else begin
      step <= seen_reg && (fe_slot == 3'd6);
    end
  end

  // settings in force per stage
  dm_ifm_cfg #(
      .LINE_STAGES(LINE_STAGES)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .realign          (fe_realign),
      .run              (run),
      .step             (step),
      .idle             (idle),
      .slot             (fe_slot),
      .sample_index     (fe_sample_index),
      .cfg_pending      (cfg_pending),
      .cfg_pending_valid(cfg_pending_valid),
      .cfg_taken        (cfg_taken),
      .epoch_index      (epoch_index),
      .epoch_armed      (epoch_armed),
      .in_flight        (in_flight),
      .cfg_in           (cfg_in),
      .blank_pre        (blank_pre),
      .blank_post       (blank_post),
      .notch_cfg        (notch_cfg),
      .notch_mode       (notch_mode),
      .gain_mode        (gain_mode),
      .gain_manual      (gain_manual),
      .gain_threshold   (gain_threshold),
      .gain_window      (gain_window),
      .gain_target      (gain_target),
      .gain_hyst        (gain_hyst),
      .record           (record),
      .events           (events)
  );

  // input stage, exclusion, running mean, overload and the blank stage
  dm_ifm_blank u_blank (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (fe_realign),
      .first           (fe_sample_valid),
      .run             (run),
      .slot            (fe_slot),
      .in_i            (fe_sample_i),
      .in_q            (fe_sample_q),
      .agc_window_event(fe_agc_window_event),
      .agc_window      (fe_agc_window),
      .mode            (cfg_in[`DM_IFM_CFG_BLANK_MODE]),
      .threshold       (cfg_in[`DM_IFM_CFG_THRESHOLD]),
      .mult            (cfg_in[`DM_IFM_CFG_MULT]),
      .mean_shift      (cfg_in[`DM_IFM_CFG_MEAN_SHIFT]),
      .pre             (cfg_in[`DM_IFM_CFG_PRE]),
      .post            (cfg_in[`DM_IFM_CFG_POST]),
      .overload_set    (cfg_in[`DM_IFM_CFG_OVL_SET]),
      .overload_clear  (cfg_in[`DM_IFM_CFG_OVL_CLEAR]),
      .overload_hold   (cfg_in[`DM_IFM_CFG_OVL_HOLD]),
      .hot             (hot),
      .hot_overload    (hot_overload),
      .exclude         (fe_exclude),
      .overload        (overload),
      .stage_valid     (line_valid),
      .tap             (tap),
      .stage_pre       (blank_pre),
      .stage_post      (blank_post),
      .blanked         (blanked)
  );

  // input register and delay line
  dm_ifm_line #(
      .STAGES(LINE_STAGES)
  ) u_line (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (fe_realign),
      .step        (step),
      .slot        (fe_slot),
      .in_valid    (1'b1),
      .in_i        (fe_sample_i),
      .in_q        (fe_sample_q),
      .in_hot      (hot),
      .in_overload (hot_overload),
      .pre         (blank_pre),
      .out_valid   (line_valid),
      .out_i       (line_i),
      .out_q       (line_q),
      .out_overload(line_overload),
      .tap         (tap)
  );

  // blank register
  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      blank_valid_reg <= 1'b0;
      blank_flag_reg <= 1'b0;
      blank_overload_reg <= 1'b0;
    end else if (step) begin
      blank_valid_reg <= line_valid;
      blank_flag_reg <= line_valid && blanked;
      blank_overload_reg <= line_valid && line_overload;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      blank_i_reg <= blanked ? 6'd0 : line_i;
      blank_q_reg <= blanked ? 6'd0 : line_q;
    end
  end

  // restart held until the next step
  always @(posedge clk) begin
    if (!rst_n || step) begin
      restart_hold_reg <= 2'b00;
    end else begin
      restart_hold_reg <= restart_hold_reg | notch_restart;
    end
  end

  // notch sections
  dm_ifm_notch u_section1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (fe_realign),
      .slot     (fe_slot),
      .step     (step),
      .in_valid (blank_valid_reg),
      .in_i     ({{(SEC_W - SEC_FRAC - 6) {blank_i_reg[5]}}, blank_i_reg, {SEC_FRAC{1'b0}}}),
      .in_q     ({{(SEC_W - SEC_FRAC - 6) {blank_q_reg[5]}}, blank_q_reg, {SEC_FRAC{1'b0}}}),
      .in_blank (blank_flag_reg),
      .cfg      (notch_cfg),
      .restart  (restart_now[0]),
      .out_valid(section1_valid),
      .out_i    (section1_i),
      .out_q    (section1_q),
      .out_blank(section1_blank),
      .detect   (section1_detect),
      .freq     (section1_freq),
      .ratio    (section1_ratio)
  );

  dm_ifm_notch u_section2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (fe_realign),
      .slot     (fe_slot),
      .step     (step),
      .in_valid (section1_valid),
      .in_i     (section1_i),
      .in_q     (section1_q),
      .in_blank (section1_blank),
      .cfg      (notch_cfg),
      .restart  (restart_now[1]),
      .out_valid(section2_valid),
      .out_i    (section2_i),
      .out_q    (section2_q),
      .out_blank(section2_blank),
      .detect   (section2_detect),
      .freq     (section2_freq),
      .ratio    (section2_ratio)
  );

  // blanker output and section 1 delayed beside the sections
  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      side_valid_reg <= {SIDE{1'b0}};
      side_blanked_reg <= {SIDE{1'b0}};
      side_overload_reg <= {SIDE{1'b0}};
      early_detect_reg <= 2'b00;
    end else if (step) begin
      side_valid_reg <= {side_valid_reg[SIDE-2:0], blank_valid_reg};
      side_blanked_reg <= {side_blanked_reg[SIDE-2:0], blank_flag_reg};
      side_overload_reg <= {side_overload_reg[SIDE-2:0], blank_overload_reg};
      early_detect_reg <= {early_detect_reg[0], section1_detect};
    end
  end

  always @(posedge clk) begin
    if (step) begin
      side_i_reg[0] <= blank_i_reg;
      side_q_reg[0] <= blank_q_reg;
      for (k = 1; k < SIDE; k = k + 1) begin
        side_i_reg[k] <= side_i_reg[k-1];
        side_q_reg[k] <= side_q_reg[k-1];
      end
      early_i_reg[0] <= section1_i;
      early_q_reg[0] <= section1_q;
      early_freq_reg[0] <= section1_freq;
      early_ratio_reg[0] <= section1_ratio;
      early_i_reg[1] <= early_i_reg[0];
      early_q_reg[1] <= early_q_reg[0];
      early_freq_reg[1] <= early_freq_reg[0];
      early_ratio_reg[1] <= early_ratio_reg[0];
    end
  end

  // source selection
  always @* begin
    case (notch_mode)
      `DM_IFM_NOTCH_BLANKER: source = 2'd0;
      `DM_IFM_NOTCH_SECTION1: source = 2'd1;
      `DM_IFM_NOTCH_SECTION2: source = 2'd2;
      default: source = {1'b0, early_detect_reg[1]} + {1'b0, section2_detect};
    endcase
    case (source)
      2'd0: begin
        source_i = {
          {(SEC_W - SEC_FRAC - 6) {side_i_reg[SIDE-1][5]}}, side_i_reg[SIDE-1], {SEC_FRAC{1'b0}}
        };
        source_q = {
          {(SEC_W - SEC_FRAC - 6) {side_q_reg[SIDE-1][5]}}, side_q_reg[SIDE-1], {SEC_FRAC{1'b0}}
        };
      end
      2'd1: begin
        source_i = early_i_reg[1];
        source_q = early_q_reg[1];
      end
      default: begin
        source_i = section2_i;
        source_q = section2_q;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      select_valid_reg <= 1'b0;
      select_blanked_reg <= 1'b0;
      select_overload_reg <= 1'b0;
      select_detect1_reg <= 1'b0;
      select_detect2_reg <= 1'b0;
      select_source_reg <= 2'd0;
    end else if (step) begin
      select_valid_reg <= side_valid_reg[SIDE-1];
      select_blanked_reg <= side_blanked_reg[SIDE-1];
      select_overload_reg <= side_overload_reg[SIDE-1];
      select_detect1_reg <= side_valid_reg[SIDE-1] && early_detect_reg[1];
      select_detect2_reg <= side_valid_reg[SIDE-1] && section2_detect;
      select_source_reg <= side_valid_reg[SIDE-1] ? source : 2'd0;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      select_i_reg <= source_i;
      select_q_reg <= source_q;
      select_freq1_reg <= early_freq_reg[1];
      select_ratio1_reg <= early_ratio_reg[1];
      select_freq2_reg <= section2_freq;
      select_ratio2_reg <= section2_ratio;
    end
  end

  // digital gain
  dm_ifm_gain u_gain (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (fe_realign),
      .run          (run),
      .slot         (fe_slot),
      .in_valid     (select_valid_reg),
      .in_blanked   (select_blanked_reg),
      .in_i         (select_i_reg),
      .in_q         (select_q_reg),
      .mode         (gain_mode),
      .manual       (gain_manual),
      .threshold    (gain_threshold),
      .window       (gain_window),
      .target       (gain_target),
      .hysteresis   (gain_hyst),
      .out_i        (gain_i),
      .out_q        (gain_q),
      .out_saturated(gain_saturated),
      .out_gain     (gain_used)
  );

  // bus index: the sample leaving is L - 1 samples older than the one at the input
  always @(posedge clk) begin
    if (run && fe_slot == 3'd1) begin
      {index_borrow_reg, index_low_reg} <= {1'b0, fe_sample_index[31:0]} - {1'b0, INDEX_BACK};
    end
    if (run && fe_slot == 3'd2) begin
      index_high_reg <= fe_sample_index[63:32] - {31'd0, index_borrow_reg};
    end
  end

  // bus register
  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      sample_valid <= 1'b0;
      sample_i <= 6'd0;
      sample_q <= 6'd0;
      sample_index <= 64'd0;
      slot <= 3'd0;
      bus_started_reg <= 1'b0;
      bus_blanked_reg <= 1'b0;
      bus_overload_reg <= 1'b0;
      bus_detect1_reg <= 1'b0;
      bus_detect2_reg <= 1'b0;
      bus_source_reg <= 2'd0;
      bus_saturated_reg <= 1'b0;
      prev_blanked_reg <= 1'b0;
      prev_overload_reg <= 1'b0;
      prev_detect1_reg <= 1'b0;
      prev_detect2_reg <= 1'b0;
    end else begin
      sample_valid <= step && select_valid_reg;
      if (step && select_valid_reg) begin
        bus_started_reg <= 1'b1;
      end
      if (bus_started_reg || (step && select_valid_reg)) begin
        slot <= fe_slot + 3'd1;
      end
      if (step) begin
        prev_blanked_reg  <= sample_valid_shown && bus_blanked_reg;
        prev_overload_reg <= sample_valid_shown && bus_overload_reg;
        prev_detect1_reg  <= sample_valid_shown && bus_detect1_reg;
        prev_detect2_reg  <= sample_valid_shown && bus_detect2_reg;
      end
      if (step && select_valid_reg) begin
        sample_i <= gain_i;
        sample_q <= gain_q;
        sample_index <= {index_high_reg, index_low_reg};
        bus_blanked_reg <= select_blanked_reg;
        bus_overload_reg <= select_overload_reg;
        bus_detect1_reg <= select_detect1_reg;
        bus_detect2_reg <= select_detect2_reg;
        bus_source_reg <= select_source_reg;
        bus_saturated_reg <= gain_saturated;
      end else if (step) begin
        sample_index <= 64'd0;
        bus_blanked_reg <= 1'b0;
        bus_overload_reg <= 1'b0;
        bus_detect1_reg <= 1'b0;
        bus_detect2_reg <= 1'b0;
        bus_source_reg <= 2'd0;
        bus_saturated_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bus_gain_reg <= `DM_IFM_GAIN_UNITY;
    end else if (step && select_valid_reg) begin
      bus_gain_reg <= gain_used;
    end
  end

  // section values of the last valid bus sample, for records and events
  always @(posedge clk) begin
    if (!rst_n) begin
      bus_freq1_reg  <= 16'd0;
      bus_ratio1_reg <= 16'd0;
      bus_freq2_reg  <= 16'd0;
      bus_ratio2_reg <= 16'd0;
    end else if (step && select_valid_reg) begin
      bus_freq1_reg  <= select_freq1_reg;
      bus_ratio1_reg <= select_ratio1_reg;
      bus_freq2_reg  <= select_freq2_reg;
      bus_ratio2_reg <= select_ratio2_reg;
    end
  end

  // a valid sample is on the bus for the period
  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      sample_valid_shown <= 1'b0;
    end else if (step) begin
      sample_valid_shown <= select_valid_reg;
    end
  end

  // transitions of the sample on the bus
  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      changed_reg <= 6'd0;
      changed_valid_reg <= 1'b0;
    end else if (sample_valid) begin
      changed_valid_reg <= 1'b1;
      changed_reg <= {
        !bus_overload_reg && prev_overload_reg,
        bus_overload_reg && !prev_overload_reg,
        !bus_detect2_reg && prev_detect2_reg,
        bus_detect2_reg && !prev_detect2_reg,
        !bus_detect1_reg && prev_detect1_reg,
        bus_detect1_reg && !prev_detect1_reg
      };
    end else if (step) begin
      changed_valid_reg <= 1'b0;
    end
  end

  // events
  always @(posedge clk) begin
    if (!rst_n) begin
      latch_seen_reg <= 1'b0;
    end else begin
      latch_seen_reg <= latch_epoch;
    end
  end

  dm_ifm_evt u_evt (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot         (fe_slot),
      .changed_valid(changed_valid_reg),
      .changed      (changed_reg),
      .enable       (events),
      .index        (sample_index),
      .freq1        (bus_freq1_reg),
      .ratio1       (bus_ratio1_reg),
      .freq2        (bus_freq2_reg),
      .ratio2       (bus_ratio2_reg),
      .latch        (latch),
      .armed        (epoch_armed),
      .m_evt_valid  (m_evt_valid),
      .m_evt_ready  (m_evt_ready),
      .m_evt_data   (m_evt_data),
      .m_evt_last   (m_evt_last),
      .irq_event    (irq_event),
      .lost_count   (lost_count)
  );

  // front-end record
  dm_ifm_rec u_rec (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .latch        (latch),
      .armed        (epoch_armed),
      .bus_valid    (sample_valid_shown),
      .bus_blanked  (bus_blanked_reg),
      .bus_overload (bus_overload_reg),
      .bus_detect1  (bus_detect1_reg),
      .bus_insert1  (bus_insert1),
      .bus_detect2  (bus_detect2_reg),
      .bus_insert2  (bus_insert2),
      .bus_source   (bus_source_reg),
      .bus_saturated(bus_saturated_reg),
      .bus_gain     (bus_gain_reg),
      .bus_freq1    (bus_freq1_reg),
      .bus_ratio1   (bus_ratio1_reg),
      .bus_freq2    (bus_freq2_reg),
      .bus_ratio2   (bus_ratio2_reg),
      .prev_blanked (prev_blanked_reg),
      .prev_overload(prev_overload_reg),
      .prev_detect1 (prev_detect1_reg),
      .prev_detect2 (prev_detect2_reg),
      .fe_agc_gain  (fe_agc_gain),
      .fe_agc_count (fe_agc_count),
      .fe_dc_i      (fe_dc_i),
      .fe_dc_q      (fe_dc_q),
      .rec_flags    (rec_flags),
      .rec_words    (rec_words)
  );

  // totals for the registers
  always @(posedge clk) begin
    if (!rst_n) begin
      blanked_total_reg   <= 32'd0;
      saturated_total_reg <= 32'd0;
    end else if (step && sample_valid_shown) begin
      if (bus_blanked_reg && blanked_total_reg != 32'hFFFFFFFF) begin
        blanked_total_reg <= blanked_total_reg + 32'd1;
      end
      if (bus_saturated_reg && saturated_total_reg != 32'hFFFFFFFF) begin
        saturated_total_reg <= saturated_total_reg + 32'd1;
      end
    end
  end

  assign status[`DM_IFM_STATUS_OVERLOAD] = overload;
  assign status[`DM_IFM_STATUS_DETECT1] = bus_detect1_reg;
  assign status[`DM_IFM_STATUS_INSERT1] = bus_insert1;
  assign status[`DM_IFM_STATUS_DETECT2] = bus_detect2_reg;
  assign status[`DM_IFM_STATUS_INSERT2] = bus_insert2;
  assign status[`DM_IFM_STATUS_SOURCE] = bus_source_reg;
  assign status[`DM_IFM_STATUS_RECORD] = record;
  assign status[`DM_IFM_STATUS_EVENTS] = events;
  assign status[`DM_IFM_STATUS_IN_FLIGHT] = in_flight;
  assign status[`DM_IFM_STATUS_GAIN] = bus_gain_reg;
  assign status[`DM_IFM_STATUS_FREQ1] = section1_freq;
  assign status[`DM_IFM_STATUS_FREQ2] = section2_freq;
  assign status[`DM_IFM_STATUS_RATIO1] = section1_ratio;
  assign status[`DM_IFM_STATUS_RATIO2] = section2_ratio;
  assign status[`DM_IFM_STATUS_BLANKED] = blanked_total_reg;
  assign status[`DM_IFM_STATUS_SATURATED] = saturated_total_reg;
  assign status[`DM_IFM_STATUS_LOST] = lost_count;

endmodule
