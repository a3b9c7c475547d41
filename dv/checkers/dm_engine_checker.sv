module dm_engine_checker #(
    parameter int ENGINE = 0
) (
    input clk,
    input rst_n,

    // sample strobe and command bus
    input        sample_valid,
    input [63:0] sample_index,
    input        cmd_valid,
    input [ 4:0] cmd_channel,
    input [ 2:0] cmd_op,
    input [63:0] cmd_index,

    // N7 of the channel turn
    input        turn_valid,
    input [ 2:0] turn_channel,
    input [63:0] turn_index,
    input        turn_integrate,
    input        turn_restart,
    input        turn_dump,
    input [31:0] turn_frac,
    input [11:0] turn_chip,
    input        turn_long,
    input [31:0] turn_code_rate,
    input [17:0] turn_length,
    input [63:0] turn_first,
    input [51:0] turn_mode,
    input        turn_latch,
    input [ 6:0] turn_flags,
    input [ 4:0] turn_epoch,

    // window state as the taps of that turn read it
    input [47:0] window_assigned,
    input [47:0] window_filled,
    input [11:0] window_tag     [48],

    // N5 of a swap
    input        swap_valid,
    input [ 2:0] swap_channel,
    input [11:0] swap_chip,
    input        swap_long,
    input        swap_target_valid,
    input [12:0] swap_offset,
    input [ 7:0] swap_target_pilot,
    input [ 7:0] swap_target_data,
    input        swap_target_long,
    input [15:0] swap_slots,

    // N1 decision on a slew
    input decide_valid,
    input decide_slew_waiting,

    // code fetch port
    input        m_code_valid,
    input        m_code_ready,
    input [13:0] m_code_addr,
    input        m_code_rvalid,
    input [ 5:0] fetches_outstanding,

    // run tags
    input        run_valid,
    input [ 3:0] run_tag,
    input [31:0] run_tags,
    input [31:0] ch_state,
    input [79:0] trk_slot_tags
);

  localparam int LENGTH_MAX = 262143;
  localparam longint RATE_MAX = 64'h0800_0000;

  // previous sample of each channel
  logic          previous_valid[8];
  longint        previous_index[8];
  logic   [31:0] previous_frac [8];
  logic   [11:0] previous_chip [8];
  logic          previous_long [8];
  logic   [31:0] previous_rate [8];
  longint        boundary_index[8];
  logic          boundary_known[8];

  function automatic int code_length(input logic long_code);
    return long_code ? 1023 : 4092;
  endfunction

  // tap chip from the replica phase, independent of the tap adders
  function automatic int tap_chip(input logic [11:0] chip, input logic [31:0] frac,
                                  input longint offset, input logic long_code);
    longint span = longint'(code_length(long_code)) <<< 32;
    longint position = (longint'(chip) <<< 32) + longint'(frac) + offset;
    if (position < 0) position += span;
    if (position >= span) position -= span;
    return int'(position >>> 32);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 8; s++) begin
        previous_valid[s] <= 1'b0;
        boundary_known[s] <= 1'b0;
      end
    end else if (turn_valid) begin
      automatic int s = turn_channel;
      automatic int length = code_length(previous_long[s]);
      automatic logic continued = previous_valid[s] && (previous_index[s] == turn_index - 1);
      automatic
      logic
      crossing = continued && (previous_chip[s] == 12'(length - 1)) &&
          ({1'b0, previous_frac[s]} + {1'b0, previous_rate[s]} >= 33'h1_0000_0000);

      // every dump spans exactly the samples since the channel's last boundary
      if (turn_dump) begin
        a_dump_running :
        assert (continued)
        else $error("dump of channel %0d at %0d without a running integration", s, turn_index);
        a_dump_first :
        assert (boundary_known[s] && turn_first == 64'(boundary_index[s]))
        else
          $error(
              "dump of channel %0d at %0d starts at %0d, last boundary %0d",
              s,
              turn_index,
              turn_first,
              boundary_index[s]
          );
        a_dump_length :
        assert (longint'(turn_length) == turn_index - turn_first)
        else
          $error(
              "dump of channel %0d at %0d has length %0d from %0d",
              s,
              turn_index,
              turn_length,
              turn_first
          );
        a_dump_cause :
        assert (crossing || turn_length == 18'(LENGTH_MAX) || !turn_integrate)
        else $error("dump of channel %0d at %0d without a crossing, cap or stop", s, turn_index);
      end
      if (crossing && turn_integrate) begin
        a_crossing_dumps :
        assert (turn_dump && turn_restart)
        else $error("channel %0d crossed an epoch at %0d without a dump", s, turn_index);
      end
      if (continued && turn_integrate && !turn_dump) begin
        a_no_cap_skip :
        assert (turn_index - boundary_index[s] < LENGTH_MAX)
        else $error("channel %0d passed the length cap at %0d", s, turn_index);
      end

      if (turn_restart) begin
        boundary_index[s] <= turn_index;
        boundary_known[s] <= 1'b1;
      end
      previous_valid[s] <= turn_integrate;
      previous_index[s] <= turn_index;
      previous_frac[s]  <= turn_frac;
      previous_chip[s]  <= turn_chip;
      previous_long[s]  <= turn_long;
      previous_rate[s]  <= turn_code_rate;
    end
  end

  // taps read filled entries that hold their chip
  always_ff @(posedge clk) begin
    if (rst_n && turn_valid && turn_integrate) begin
      automatic longint early = longint'(turn_mode[35:20]) <<< 16;
      automatic longint very = longint'(turn_mode[51:36]) <<< 16;
      automatic longint offset[6] = '{very, early, 0, -early, -very, 0};
      a_rate_limit :
      assert (longint'(turn_code_rate) <= RATE_MAX)
      else $error("channel %0d code rate %h above the window limit", turn_channel, turn_code_rate);
      a_chip_range :
      assert (int'(turn_chip) < code_length(turn_long))
      else $error("channel %0d chip %0d out of range", turn_channel, turn_chip);
      for (int t = 0; t < 6; t++) begin
        automatic int chip = tap_chip(turn_chip, turn_frac, offset[t], turn_long);
        automatic int entry = int'(turn_channel) * 6 + (t == 5 ? 3 : 0) + chip % 3;
        a_tap_filled :
        assert (window_assigned[entry] && window_filled[entry] && window_tag[entry] == 12'(chip))
        else
          $error(
              "channel %0d tap %0d at %0d reads entry %0d (assigned %0b filled %0b tag %0d) for chip %0d",
              turn_channel,
              t,
              turn_index,
              entry,
              window_assigned[entry],
              window_filled[entry],
              window_tag[entry],
              chip
          );
      end
    end
  end

  // a swap finds its target prefetched for the move it serves
  always_ff @(posedge clk) begin
    if (rst_n && swap_valid) begin
      a_swap_target :
      assert (swap_target_valid && swap_offset <= 13'd2 && swap_target_long == swap_long &&
              {swap_target_data, swap_target_pilot} == swap_slots)
      else
        $error(
            "swap of channel %0d at chip %0d: target valid %0b offset %0d slots %h/%h, mode slots %h",
            swap_channel,
            swap_chip,
            swap_target_valid,
            swap_offset,
            swap_target_data,
            swap_target_pilot,
            swap_slots
        );
    end
  end

  // commands reach the engine from t0(c) + 2 to t0(c) + 9
  logic   [1:0] strobes;
  longint       strobe_index;
  longint       strobe_previous;
  int           strobe_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobes <= 2'd0;
    end else if (sample_valid) begin
      strobes <= (strobes == 2'd2) ? strobes : strobes + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      strobe_index <= longint'(sample_index);
      strobe_previous <= strobe_index;
      strobe_age <= 1;
    end else begin
      strobe_age <= strobe_age + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && strobes == 2'd2 && cmd_valid && cmd_channel[4:3] == 2'(ENGINE)) begin
      a_command_window :
      assert ((strobe_age >= 2 && strobe_age <= 8 && longint'(cmd_index) == strobe_index) ||
              (strobe_age == 1 && longint'(cmd_index) == strobe_previous))
      else
        $error(
            "command for channel %0d with index %0d arrived %0d cycles after the strobe of %0d",
            cmd_channel,
            cmd_index,
            strobe_age,
            strobe_index
        );
    end
  end

  // a slew is normalized by the time it is due at a full boundary
  a_slew_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) decide_valid |-> !decide_slew_waiting);

  // fetch port
  // rst_n as sampled is part of the antecedent, because a one-cycle reset ends
  // at the edge that starts an attempt on the reset cycle's values
  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_code_valid && !m_code_ready |=> m_code_valid && $stable(
      m_code_addr
  ));

  a_fetch_address :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_valid |-> m_code_addr < 14'd13824);

  a_fetch_response :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_rvalid |-> fetches_outstanding != 0);

  // every fetch is answered within the code memory's bound, counting the cycle it was
  // first presented and the cycle of its response
  localparam longint FETCH_BOUND = 70;
  logic   fetch_bound_on;
  longint fetch_cycle;
  longint fetch_start;
  logic   fetch_waiting;
  longint fetch_presented[$];

  initial fetch_bound_on = !$test$plusargs("fetch_bound_off");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_cycle <= 0;
      fetch_waiting <= 1'b0;
      fetch_presented.delete();
    end else begin
      automatic longint start = fetch_waiting ? fetch_start : fetch_cycle;
      if (m_code_rvalid && fetch_presented.size() != 0) begin
        a_fetch_bound :
        assert (!fetch_bound_on || fetch_cycle - fetch_presented[0] + 1 <= FETCH_BOUND)
        else
          $error(
              "code fetch served in %0d cycles, bound %0d",
              fetch_cycle - fetch_presented[0] + 1,
              FETCH_BOUND
          );
        void'(fetch_presented.pop_front());
      end
      if (m_code_valid && m_code_ready) fetch_presented.push_back(start);
      if (m_code_valid && !fetch_waiting) fetch_start <= fetch_cycle;
      fetch_waiting <= m_code_valid && !m_code_ready;
      fetch_cycle <= fetch_cycle + 1;
    end
  end

  // cover points
  localparam int FLAG_MODE_APPLIED = 2;
  localparam int FLAG_JUMPED = 4;
  localparam int FLAG_SLEWED = 5;

  wire turn_epoch_start = turn_valid && turn_restart && turn_dump;
  wire turn_at_code_wrap = !turn_long && (turn_chip == 12'd0 || turn_chip == 12'd4091);
  wire turn_at_secondary_wrap = turn_epoch == 5'd0 && turn_chip == 12'd0 ||
                                turn_epoch == 5'd24 && turn_chip == 12'd4091;

  c_epoch_latch_apply :
  cover property (@(posedge clk) disable iff (!rst_n)
    turn_epoch_start && turn_latch && turn_flags[FLAG_MODE_APPLIED]);

  c_jump_at_code_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    turn_valid && turn_restart && turn_flags[FLAG_JUMPED] && turn_at_code_wrap);

  c_jump_at_secondary_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    turn_valid && turn_restart && turn_flags[FLAG_JUMPED] && turn_at_code_wrap && turn_at_secondary_wrap);

  c_slew_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n)
    turn_epoch_start && turn_latch && turn_flags[FLAG_SLEWED]);

  c_fetch_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_code_valid && !m_code_ready);

  // An accepted command never takes the tag of a dump that waits in dm_trk or
  // of the channel's run while it runs, so no old dump can match the new tag.
  logic [9:0] accepted_entries;
  logic [3:0] accepted_run;
  logic accepted_running;
  always_ff @(posedge clk) begin
    accepted_entries <= trk_slot_tags[10*cmd_channel[2:0]+:10];
    accepted_run <= run_tags[4*cmd_channel[2:0]+:4];
    accepted_running <= ch_state[4*cmd_channel[2:0]];
  end

  a_run_tag_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_valid |-> !(accepted_entries[4] && accepted_entries[3:0] == run_tag) &&
                  !(accepted_entries[9] && accepted_entries[8:5] == run_tag));

  a_run_tag_free_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_valid && accepted_running |-> accepted_run != run_tag);

  // The run tag stays live for 32 cycles after the channel stops running, and
  // the tag of a START while it is pending or waits for its S0. ch_state shows
  // a START from the cycle of its run pulse, so a command in that cycle takes
  // the START's tag from the pulse.
  localparam logic [2:0] OP_START = 3'd1;
  localparam int RUN_TAIL = 32;

  int          run_age      [8];
  logic [ 3:0] start_tag    [8];
  logic        accepted_tail;
  logic        accepted_start_held;
  logic [ 3:0] accepted_start_tag;
  logic        accepted_op_start;
  logic [ 2:0] accepted_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 8; s++) begin
        run_age[s]   <= RUN_TAIL + 1;
        start_tag[s] <= '0;
      end
    end else begin
      for (int s = 0; s < 8; s++) begin
        if (ch_state[4*s]) run_age[s] <= 0;
        else if (run_age[s] <= RUN_TAIL) run_age[s] <= run_age[s] + 1;
      end
      if (run_valid && accepted_op_start) start_tag[accepted_channel] <= run_tag;
    end
    accepted_tail <= ch_state[4*cmd_channel[2:0]] || run_age[cmd_channel[2:0]] < RUN_TAIL;
    accepted_start_held <= ch_state[4*cmd_channel[2:0]+1];
    accepted_start_tag <= run_valid && accepted_op_start && accepted_channel == cmd_channel[2:0] ?
                          run_tag : start_tag[cmd_channel[2:0]];
    accepted_op_start <= cmd_op == OP_START;
    accepted_channel <= cmd_channel[2:0];
  end

  a_run_tag_free_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_valid && accepted_tail |-> accepted_run != run_tag);

  a_run_tag_free_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_valid && accepted_start_held |-> accepted_start_tag != run_tag);

endmodule

module dm_engine_acc_checker (
    input         clk,
    input         rst_n,
    input         add_valid,
    input         add_restart,
    input [383:0] add_sums,
    input [191:0] add_products
);

  localparam longint SUM_BOUND = 2080367424;

  // the sum before it is cut to 32 bits, so a wrap cannot hide
  always_ff @(posedge clk) begin
    if (rst_n && add_valid) begin
      for (int k = 0; k < 12; k++) begin
        automatic longint base = add_restart ? 0 : longint'($signed(add_sums[k*32+:32]));
        automatic longint sum = base + longint'($signed(add_products[k*16+:16]));
        a_sum_bound :
        assert (sum <= SUM_BOUND && sum >= -SUM_BOUND)
        else $error("accumulator %0d reached %0d", k, sum);
      end
    end
  end

endmodule
