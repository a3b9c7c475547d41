module dm_acq_checker #(
    parameter int DWELLS = 4,
    parameter int FFT_POINTS = 16384
) (
    input logic              clk,
    input logic              rst_n,
    input logic              twiddle_ready,
    input logic              capture_busy,
    input logic              search_busy,
    input logic              m_code_valid,
    input logic              m_code_ready,
    input logic [      13:0] m_code_addr,
    input logic              m_code_rvalid,
    input logic              m_rec_valid,
    input logic              m_rec_ready,
    input logic [      63:0] m_rec_data,
    input logic              m_rec_last,
    input logic              search_accept,
    input logic              capture_accept,
    input logic              snapshot_lock,
    input logic              snapshot_write,
    input logic              snapshot_read,
    input logic              fft_sync,
    input logic              source_code,
    input logic              source_snapshot,
    input logic              source_multiply,
    input logic              flip,
    input logic [      31:0] turned_input,
    input logic [       1:0] lane_sync,
    input logic              snapshot_end,
    input logic              code_load,
    input logic [       1:0] buffer_read,
    input logic [       1:0] buffer_write,
    input logic              descriptor_push,
    input logic              descriptor_pop,
    input logic [       2:0] outstanding,
    input logic              sink_done,
    input logic              frame_done,
    input logic [2*DWELLS-1:0] spectrum_write,
    input logic [2*DWELLS-1:0] spectrum_read,
    input logic [       1:0] code_write,
    input logic [       1:0] code_read,
    input logic              map_read,
    input logic              map_write,
    input logic              profile_read,
    input logic              profile_write,
    input logic              peak_read,
    input logic [       2:0] refusal_count,
    input logic              capture_start,
    input logic              search_start,
    input logic              cmd_hold,
    input logic              search_refused,
    input logic              search_queued,
    input logic              capture_refused,
    input logic              capture_queued
);

  // code read port
  int code_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_pending <= 0;
    end else begin
      code_pending <= code_pending + int'(m_code_valid && m_code_ready) - int'(m_code_rvalid);
    end
  end

  // The hold rules take rst_n as sampled in the antecedent, because a one-cycle
  // reset ends at the edge that starts an attempt on the reset cycle's values.
  code_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_code_valid && !m_code_ready |=> m_code_valid && $stable(
      m_code_addr
  ));

  code_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_rvalid |-> code_pending > 0);

  // record stream: held until taken, eight beats a record
  int beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= 0;
    end else if (m_rec_valid && m_rec_ready) begin
      beat <= m_rec_last ? 0 : beat + 1;
    end
  end

  record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ) && $stable(
      m_rec_last
  ));

  record_last_on_eighth :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> (m_rec_last == (beat == 7)));

  record_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && beat == 0 |-> m_rec_data[3:0] == 4'd3 && m_rec_data[8:4] == 5'd0 &&
      m_rec_data[63:32] == 32'd0);

  // commands
  search_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) search_accept |-> twiddle_ready);

  one_command_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(search_accept && capture_accept));

  search_not_during_capture :
  assert property (@(posedge clk) disable iff (!rst_n) search_accept |-> !capture_busy);

  snapshot_locked :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_lock |-> !snapshot_write);

  snapshot_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(snapshot_write && snapshot_read));

  lock_within_search :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_lock |-> search_busy);

  // the snapshot is released in the cycle after the last read of the last
  // forward frame, and not before
  snapshot_read_locked :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_read |-> snapshot_lock);

  snapshot_release_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_busy && $fell(snapshot_lock) |-> $past(snapshot_end) && !snapshot_read);

  snapshot_end_releases :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_end |=> !snapshot_lock);

  // the two lanes: frames in the same cycles, both spectrum sets written and
  // read together, and lane 1 fed zeros in the inverse frames without FLIP
  lanes_in_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) lane_sync[0] == lane_sync[1]);

  spectrum_sets_written_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      spectrum_write[DWELLS-1:0] == spectrum_write[2*DWELLS-1:DWELLS]);

  spectrum_sets_read_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      spectrum_read[DWELLS-1:0] == spectrum_read[2*DWELLS-1:DWELLS]);

  turned_lane_idle_without_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      source_multiply && !flip |-> turned_input == '0);

  flip_within_search :
  assert property (@(posedge clk) disable iff (!rst_n) flip |-> search_busy);

  // a reset stops a search at once: no code buffer, spectrum, map or profile
  // access from reset until the next search loads its codes
  logic loaded_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_since_reset <= 1'b0;
    end else if (code_load) begin
      loaded_since_reset <= 1'b1;
    end
  end

  idle_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !loaded_since_reset |-> buffer_read == '0 && spectrum_read == '0 && spectrum_write == '0 &&
      code_read == '0 && code_write == '0 && !map_read && !map_write && !profile_read &&
      !profile_write && !peak_read);

  buffer_written_by_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_write != '0 |-> loaded_since_reset);

  // frames: exactly one source starts with each sync, sources never overlap
  sync_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) fft_sync |-> $onehot(
      {source_code, source_snapshot, source_multiply}
  ));

  sources_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {source_code, source_snapshot, source_multiply}
  ));

  // descriptor queue and frame count
  int queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= 0;
    end else begin
      queued <= queued + int'(descriptor_push) - int'(descriptor_pop);
    end
  end

  descriptor_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      descriptor_pop |-> queued > 0 || descriptor_push);

  descriptor_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queued <= 4);

  frames_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= 3 && !(sink_done && frame_done));

  frames_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sink_done || frame_done) |-> outstanding > 0);

  // single-port RAMs: one access a cycle
  spectrum_port :
  assert property (@(posedge clk) disable iff (!rst_n) (spectrum_write & spectrum_read) == '0);

  code_spectrum_port :
  assert property (@(posedge clk) disable iff (!rst_n) (code_write & code_read) == '0);

  map_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(map_read && map_write));

  map_alternates :
  assert property (@(posedge clk) disable iff (!rst_n) map_write |=> !map_write);

  profile_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {profile_read, profile_write, peak_read}
  ));

  profile_alternates :
  assert property (@(posedge clk) disable iff (!rst_n) profile_write |=> !profile_write);

  refusal_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) refusal_count <= 3'd4);

  // the source keeps the hold, and then every refusal finds a queue entry
  command_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) capture_start || search_start |-> !$past(
      cmd_hold
  ));

  search_refusal_queued :
  assert property (@(posedge clk) disable iff (!rst_n) search_refused |-> search_queued);

  capture_refusal_queued :
  assert property (@(posedge clk) disable iff (!rst_n) capture_refused |-> capture_queued);

  // cover points
  logic record_refused;
  logic record_bpsk;
  logic [15:0] record_delay;
  logic signed [15:0] record_doppler;
  logic signed [15:0] record_span;

  always_ff @(posedge clk) begin
    if (m_rec_valid && m_rec_ready) begin
      if (beat == 0) begin
        record_refused <= m_rec_data[9];
        record_bpsk <= m_rec_data[12];
      end
      if (beat == 3) begin
        record_delay <= m_rec_data[15:0];
        record_doppler <= m_rec_data[31:16];
      end
      if (beat == 5) record_span <= {8'd0, m_rec_data[39:32]};
    end
  end

  wire record_end = m_rec_valid && m_rec_ready && m_rec_last && !record_refused;
  wire [16:0] record_length = record_bpsk ? 17'd4096 : 17'(FFT_POINTS);

  c_peak_wrap_low :
  cover property (@(posedge clk) disable iff (!rst_n) record_end && record_delay < 16'd4);

  c_peak_wrap_high :
  cover property (@(posedge clk) disable iff (!rst_n) record_end && {1'b0, record_delay} + 17'd4 >= record_length);

  c_peak_span_low :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_end && record_span != 16'sd0 && record_doppler == -record_span);

  c_peak_span_high :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_end && record_span != 16'sd0 && record_doppler == record_span);

  c_search_refused :
  cover property (@(posedge clk) disable iff (!rst_n) search_refused);

  c_capture_refused :
  cover property (@(posedge clk) disable iff (!rst_n) capture_refused);

  c_command_hold :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(cmd_hold));

endmodule
