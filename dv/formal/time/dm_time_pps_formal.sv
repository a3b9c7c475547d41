module dm_time_pps_formal #(
    parameter bit NO_WRAP = 0
) (
    input        clk,
    input        rst_n,
    input [95:0] pps_time,
    input        pps_arm,
    input [31:0] pps_width,
    input        queue_empty
);

  localparam logic [1:0] MODE_STEERED = 2'd2;
  localparam int POSITION_W = 67;
  localparam int CHECK_CYCLES = 5;
  localparam logic [POSITION_W-1:0] LEAD = 67'd16;
  localparam logic [POSITION_W-1:0] FIRE_AHEAD = 67'd2;

  wire        pps;
  wire        pps_armed;
  wire        pps_fired;
  wire        pps_skipped;
  wire [31:0] pps_qerr;
  wire [95:0] record_time;
  wire [63:0] record_index;
  wire [ 2:0] record_slot;
  wire [63:0] record_count;

  // sample bus after alignment: the position advances by one every cycle
  logic [POSITION_W-1:0] position;
  always_ff @(posedge clk) position <= position + 1'b1;

  dm_time_pps dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sample_index   (position[POSITION_W-1:3]),
      .slot           (position[2:0]),
      .pps_mode       (MODE_STEERED),
      .pps_time       (pps_time),
      .pps_arm        (pps_arm),
      .pps_period     (32'd0),
      .pps_period_frac(32'd0),
      .pps_width      (pps_width),
      .queue_empty    (queue_empty),
      .pps            (pps),
      .pps_armed      (pps_armed),
      .pps_fired      (pps_fired),
      .pps_skipped    (pps_skipped),
      .pps_qerr       (pps_qerr),
      .record_time    (record_time),
      .record_index   (record_index),
      .record_slot    (record_slot),
      .record_count   (record_count)
  );

  // reset in the first cycle, then one cycle for the mode register
  logic past_valid = 1'b0;
  logic past_rst_n = 1'b0;
  logic settled = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
    settled    <= past_valid && past_rst_n && rst_n;
  end

  assume_reset_first :
  assume property (@(posedge clk) past_valid || !rst_n);

  assume_no_reset :
  assume property (@(posedge clk) !past_rst_n || rst_n);

  wire checking = settled && rst_n;

  // one command at a time: a new one only after the last has fired or skipped
  logic                  open;
  logic [POSITION_W-1:0] edge_position;
  logic                  late;
  logic [2:0]            age;
  wire  [POSITION_W-1:0] edge_of_time = POSITION_W'((pps_time + 96'h1000_0000) >> 29);

  // late when bit 66 of X - (R + 16) mod 2^67 is set
  wire  [POSITION_W-1:0] late_of_time = edge_of_time - (position + LEAD);

  assume_one_command :
  assume property (@(posedge clk) !pps_arm || (checking && !open));

  // optionally no command within 1,024 positions of the 2^67 wrap
  assume_no_wrap :
  assume property (@(posedge clk) !NO_WRAP || !pps_arm || position < {POSITION_W{1'b1}} - 67'd1024);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      age  <= '0;
    end else if (pps_arm) begin
      open          <= 1'b1;
      edge_position <= edge_of_time;
      late          <= late_of_time[POSITION_W-1];
      age           <= '0;
    end else begin
      if (pps_fired || pps_skipped) open <= 1'b0;
      if (age != 3'd7) age <= age + 1'b1;
    end
  end

  // a late edge is skipped five cycles after its command, once
  assert_skip :
  assert property (@(posedge clk) !checking ||
                   pps_skipped == (open && late && age == 3'(CHECK_CYCLES - 1)));

  // an edge in time fires in the cycle that begins at its edge, once, and
  // never later
  assert_fire :
  assert property (@(posedge clk) !checking ||
                   pps_fired == (open && !late && position == edge_position - FIRE_AHEAD));

  assert_not_both :
  assert property (@(posedge clk) !checking || !(pps_fired && pps_skipped));

  // armed from the cycle after the command to the cycle before its event
  assert_armed :
  assert property (@(posedge clk) !checking || pps_armed == (open && !pps_fired && !pps_skipped));

  // induction helpers: the command registers, the check pipeline and the
  // distance to the fire cycle follow the command
  logic [95:0] command_time;
  logic [POSITION_W-1:0] command_reference;
  always_ff @(posedge clk) begin
    if (pps_arm) begin
      command_time      <= pps_time;
      command_reference <= position;
    end
  end

  wire [POSITION_W-1:0] time_edge = command_time[95:29];
  wire [POSITION_W-1:0] edge_full = {dut.edge_top_reg, dut.edge_mid_reg, dut.edge_low_reg};
  wire [POSITION_W-1:0] limit_full = {dut.limit_top_reg, dut.limit_mid_reg, dut.limit_low_reg};
  wire [POSITION_W-1:0] target_full = {dut.target_top_reg, dut.target_mid_reg, dut.target_low_reg};
  wire [POSITION_W-1:0] distance = edge_position - FIRE_AHEAD - position;
  wire waiting_fire = open && !late && age >= 3'd4;

  assert_quiet :
  assert property (@(posedge clk) !checking || (dut.mode_reg == MODE_STEERED && !dut.series_reg &&
                   dut.report_reg == '0 && dut.advance_reg == '0 && dut.resume_wait_reg == '0 &&
                   !dut.resume_reg && dut.search_reg == '0));

  assert_command :
  assert property (@(posedge clk) !checking || !open || (dut.time_reg == command_time &&
                   dut.reference_reg == command_reference && edge_position == time_edge + 67'(command_time[28])));

  assert_stages :
  assert property (@(posedge clk) !checking || dut.stage_reg == ((open && age <= 3'd3) ? 4'(1 << age) : 4'd0));

  assert_checked :
  assert property (@(posedge clk) !checking || !open || age < 3'd3 || (edge_full == edge_position &&
                   limit_full == command_reference + LEAD && target_full == edge_position - 67'd5 &&
                   dut.borrow_reg == (edge_full[63:0] < limit_full[63:0])));

  assert_late :
  assert property (@(posedge clk) !checking || !open || age < 3'd3 || dut.late == late);

  assert_distance :
  assert property (@(posedge clk) !checking || !waiting_fire || distance < 67'h4_0000_0000_0000_0009);

  assert_armed_reg :
  assert property (@(posedge clk) !checking || (dut.armed_reg == (waiting_fire && distance >= 67'd2) &&
                   dut.due_reg == (waiting_fire && distance == 67'd1) &&
                   (!waiting_fire || dut.current_reg == (distance <= 67'd1))));

endmodule
