`include "dm_defs.vh"
`include "dm_ifm_defs.vh"

module dm_ifm_formal (
    input                     clk,
    input                     rst_n,
    input                     fe_realign,
    input                     align,
    input [             63:0] first_index,
    input [              5:0] fe_sample_i,
    input [              5:0] fe_sample_q,
    input                     fe_agc_window_event,
    input [              4:0] fe_agc_window,
    input [`DM_IFM_CFG_W-1:0] cfg_pending,
    input                     cfg_pending_valid,
    input [             63:0] epoch_index,
    input                     epoch_armed,
    input [              1:0] notch_restart,
    input                     latch_epoch,
    input                     m_evt_ready
);

  localparam int LINE = 4;
  localparam int LATENCY = LINE + 8;

  // sample bus of dm_fe: nothing until an alignment, then one sample every
  // eight cycles from any index
  logic        running;
  logic        fe_sample_valid;
  logic [ 2:0] fe_slot;
  logic [63:0] fe_sample_index;
  always_ff @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      running <= 1'b0;
      fe_sample_valid <= 1'b0;
      fe_slot <= 3'd0;
      fe_sample_index <= 64'd0;
    end else if (!running) begin
      if (align) begin
        running <= 1'b1;
        fe_sample_valid <= 1'b1;
        fe_slot <= 3'd0;
        fe_sample_index <= first_index;
      end
    end else begin
      fe_slot <= fe_slot + 1'b1;
      fe_sample_valid <= (fe_slot == 3'd7);
      if (fe_slot == 3'd7) fe_sample_index <= fe_sample_index + 1'b1;
    end
  end

  wire                        fe_exclude;
  wire                        cfg_taken;
  wire                        sample_valid;
  wire [                 5:0] sample_i;
  wire [                 5:0] sample_q;
  wire [                63:0] sample_index;
  wire [                 2:0] slot;
  wire [                 6:0] rec_flags;
  wire [               383:0] rec_words;
  wire                        m_evt_valid;
  wire [                63:0] m_evt_data;
  wire                        m_evt_last;
  wire                        irq_event;
  wire [`DM_IFM_STATUS_W-1:0] status;

  dm_ifm #(
      .LINE_STAGES(LINE)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_sample_valid    (fe_sample_valid),
      .fe_sample_i        (fe_sample_i),
      .fe_sample_q        (fe_sample_q),
      .fe_sample_index    (fe_sample_index),
      .fe_slot            (fe_slot),
      .fe_realign         (fe_realign),
      .fe_exclude         (fe_exclude),
      .fe_agc_window_event(fe_agc_window_event),
      .fe_agc_window      (fe_agc_window),
      .fe_agc_gain        (6'd32),
      .fe_agc_count       (22'd0),
      .fe_dc_i            (6'd0),
      .fe_dc_q            (6'd0),
      .cfg_pending        (cfg_pending),
      .cfg_pending_valid  (cfg_pending_valid),
      .cfg_taken          (cfg_taken),
      .epoch_index        (epoch_index),
      .epoch_armed        (epoch_armed),
      .notch_restart      (notch_restart),
      .sample_valid       (sample_valid),
      .sample_i           (sample_i),
      .sample_q           (sample_q),
      .sample_index       (sample_index),
      .slot               (slot),
      .latch_epoch        (latch_epoch),
      .rec_flags          (rec_flags),
      .rec_words          (rec_words),
      .m_evt_valid        (m_evt_valid),
      .m_evt_ready        (m_evt_ready),
      .m_evt_data         (m_evt_data),
      .m_evt_last         (m_evt_last),
      .irq_event          (irq_event),
      .status             (status)
  );

  // reset in the first cycle
  logic past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk) past_valid || !rst_n);

  // samples since the last reset or realign, up to the latency
  logic [4:0] in_count;
  always_ff @(posedge clk) begin
    if (!rst_n || fe_realign) in_count <= '0;
    else if (fe_sample_valid && in_count < LATENCY) in_count <= in_count + 1'b1;
  end

`ifndef IFM_BLANKED
  // one bus sample for every input sample, exactly LATENCY samples later,
  // with its own index, and none otherwise
  assert_out_per_in :
  assert property (@(posedge clk) !rst_n || fe_realign || !fe_sample_valid ||
                   in_count < LATENCY ||
                   (sample_valid && sample_index == fe_sample_index - 64'(LATENCY)));

  assert_out_needs_in :
  assert property (@(posedge clk) !rst_n || !sample_valid ||
                   (fe_sample_valid && in_count >= LATENCY));

  // helper invariants: the valid bits of every stage against the steps taken
  // since the alignment, and the bus index against the input index
  logic [4:0] steps;
  always_ff @(posedge clk) begin
    if (!rst_n || fe_realign) steps <= '0;
    else if (running && fe_slot == 3'd7 && steps <= LATENCY) steps <= steps + 1'b1;
  end

  wire       checking = past_valid && rst_n;
  wire [5:0] shown = {1'b0, steps} + {5'd0, running && fe_slot != 3'd0};

  assert_helper_count :
  assert property (@(posedge clk) !checking ||
                   in_count == (shown > LATENCY ? 5'(LATENCY) : shown[4:0]));

  assert_helper_seen :
  assert property (@(posedge clk) !checking ||
                   dut.seen_reg == (running && (steps != '0 || fe_slot != 3'd0)));

  assert_helper_run :
  assert property (@(posedge clk) !checking || running || (steps == '0 && fe_slot == 3'd0 &&
                   !fe_sample_valid));

  for (genvar k = 0; k <= LINE; k++) begin : g_line
    assert_helper_line :
    assert property (@(posedge clk) !checking || dut.u_line.valid_reg[k] == (steps > k));
  end

  assert_helper_blank :
  assert property (@(posedge clk) !checking || dut.blank_valid_reg == (steps > LINE + 1));

  for (genvar k = 0; k < 4; k++) begin : g_side
    assert_helper_side :
    assert property (@(posedge clk) !checking || dut.side_valid_reg[k] == (steps > LINE + 2 + k));
  end

  assert_helper_select :
  assert property (@(posedge clk) !checking || dut.select_valid_reg == (steps > LINE + 6));

  assert_helper_shown :
  assert property (@(posedge clk) !checking || dut.sample_valid_shown == (steps > LINE + 7));

  assert_helper_index_next :
  assert property (@(posedge clk) !checking || !running || fe_slot < 3'd3 ||
                   {dut.index_high_reg, dut.index_low_reg} == fe_sample_index - 64'(LATENCY - 1));

  assert_helper_index_bus :
  assert property (@(posedge clk) !checking || !dut.sample_valid_shown ||
                   sample_index == fe_sample_index - 64'(LATENCY));

`else
  // a blanked sample leaves as zero in every mode
  assert_blanked_zero :
  assert property (@(posedge clk) !rst_n || !sample_valid || !dut.bus_blanked_reg ||
                   (sample_i == 6'd0 && sample_q == 6'd0));
`endif

endmodule
