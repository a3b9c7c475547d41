module dm_acq #(
    parameter FFT_POINTS = 16384,
    parameter DWELLS     = 4
) (
    input         clk,
    input         rst_n,
    input         sample_valid,
    input  [ 5:0] sample_i,
    input  [ 5:0] sample_q,
    input  [63:0] sample_index,
    input  [63:0] acq_cmd_index,
    input         capture_start,
    input  [63:0] capture_index,
    input  [ 2:0] capture_dwells,
    input         search_start,
    input  [ 7:0] search_slot_a,
    input  [ 7:0] search_slot_b,
    input         search_two_codes,
    input         search_bpsk,
    input         search_flip,
    input  [31:0] search_centre,
    input  [ 5:0] acq_half_span,
    input  [ 2:0] acq_dwells,
    output        twiddle_ready,
    output        capture_busy,
    output        search_busy,
    output        capture_done,
    output        search_done,
    output        cmd_refused,
    output        capture_late,
    output        cmd_hold,
    output        m_code_valid,
    input         m_code_ready,
    output [13:0] m_code_addr,
    input         m_code_rvalid,
    input  [31:0] m_code_rdata,
    output        m_rec_valid,
    input         m_rec_ready,
    output [63:0] m_rec_data,
    output        m_rec_last
);

  localparam LOG2_POINTS = $clog2(FFT_POINTS);
  localparam FILL_WIDTH = LOG2_POINTS - 3;
  localparam SOURCE_LATENCY = 8;
  localparam SNAP_LATENCY = 7;
  localparam CODE_LATENCY = 8;
  localparam MUL_LATENCY = 6;
  localparam [1:0] KIND_INVERSE = 2'd3;

  // twiddle fill
  wire                  fill_we_first;
  wire                  fill_we_second;
  wire [FILL_WIDTH-1:0] fill_addr;
  wire [          31:0] fill_data;

  dm_acq_twiddle #(
      .POINTS(FFT_POINTS)
  ) u_twiddle (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill_we_first (fill_we_first),
      .fill_we_second(fill_we_second),
      .fill_addr     (fill_addr),
      .fill_data     (fill_data),
      .ready         (twiddle_ready)
  );

  // control
  wire                   capture_go;
  wire [           63:0] capture_go_index;
  wire [            2:0] capture_go_dwells;
  wire                   snap_busy;
  wire                   snap_valid;
  wire [            2:0] snap_dwells;
  wire                   snap_start;
  wire [            2:0] snap_dwell;
  wire [           31:0] snap_rate;
  wire                   snap_final;
  wire                   snap_read_end;
  wire                   code_load;
  wire                   code_loaded;
  wire                   code_start;
  wire                   code_sel;
  wire                   mul_start;
  wire [            2:0] mul_dwell;
  wire                   mul_code;
  wire [            6:0] mul_bin;
  wire                   mul_pass;
  wire                   fft_sync;
  wire                   fft_out_sync;
  wire [            1:0] fft_lane_sync;
  wire [           15:0] fft_out_re;
  wire [           15:0] fft_out_im;
  wire [           15:0] fft_turned_re;
  wire [           15:0] fft_turned_im;
  wire [            1:0] frame_kind;
  wire [            2:0] frame_dwell;
  wire                   frame_code;
  wire                   frame_first;
  wire                   frame_last;
  wire                   frame_odd;
  wire                   frame_fold;
  wire                   frame_profile_first;
  wire [            7:0] frame_bin;
  wire                   sink_done;
  wire                   frame_done;
  wire                   peak_start;
  wire                   peak_fold;
  wire                   peak_done;
  wire                   peak_read;
  wire [LOG2_POINTS-2:0] peak_addr;
  wire [           79:0] peak_rdata;
  wire [           31:0] peak_value;
  wire [           15:0] peak_delay;
  wire [            7:0] peak_bin;
  wire [           31:0] second_value;
  wire [           15:0] second_delay;
  wire [            7:0] second_bin;
  wire [           31:0] mean_power;
  wire                   refused_capture;
  wire                   refused_late;
  wire [           63:0] refused_capture_index;
  wire [            2:0] refused_capture_dwells;
  wire                   refused_search;
  wire                   refused_two_codes;
  wire                   refused_bpsk;
  wire                   refused_flip;
  wire [            7:0] refused_slot_a;
  wire [            7:0] refused_slot_b;
  wire [           63:0] refused_index;
  wire [           31:0] refused_centre;
  wire [            5:0] refused_span;
  wire [            2:0] refused_dwells;
  wire                   result_valid;
  wire [           31:0] result_cycles;
  wire                   run_two_codes;
  wire                   run_bpsk;
  wire                   run_flip;
  wire [            7:0] run_slot_a;
  wire [            7:0] run_slot_b;
  wire [           63:0] run_index;
  wire [           31:0] run_centre;
  wire [            5:0] run_span;
  wire [            2:0] run_dwells;
  wire                   result_sent;
  wire [            2:0] cmd_in_flight;

  dm_acq_ctrl #(
      .POINTS        (FFT_POINTS),
      .DWELLS        (DWELLS),
      .SOURCE_LATENCY(SOURCE_LATENCY)
  ) u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .acq_cmd_index         (acq_cmd_index),
      .capture_start         (capture_start),
      .capture_index         (capture_index),
      .capture_dwells        (capture_dwells),
      .search_start          (search_start),
      .search_slot_a         (search_slot_a),
      .search_slot_b         (search_slot_b),
      .search_two_codes      (search_two_codes),
      .search_bpsk           (search_bpsk),
      .search_flip           (search_flip),
      .search_centre         (search_centre),
      .acq_half_span         (acq_half_span),
      .acq_dwells            (acq_dwells),
      .twiddle_ready         (twiddle_ready),
      .snap_busy             (snap_busy),
      .snap_valid            (snap_valid),
      .snap_dwells           (snap_dwells),
      .capture_go            (capture_go),
      .capture_go_index      (capture_go_index),
      .capture_go_dwells     (capture_go_dwells),
      .snap_start            (snap_start),
      .snap_dwell            (snap_dwell),
      .snap_rate             (snap_rate),
      .snap_final            (snap_final),
      .snap_read_end         (snap_read_end),
      .code_load             (code_load),
      .code_loaded           (code_loaded),
      .code_start            (code_start),
      .code_sel              (code_sel),
      .mul_start             (mul_start),
      .mul_dwell             (mul_dwell),
      .mul_code              (mul_code),
      .mul_bin               (mul_bin),
      .mul_pass              (mul_pass),
      .fft_sync              (fft_sync),
      .fft_out_sync          (fft_out_sync),
      .frame_kind            (frame_kind),
      .frame_dwell           (frame_dwell),
      .frame_code            (frame_code),
      .frame_first           (frame_first),
      .frame_last            (frame_last),
      .frame_odd             (frame_odd),
      .frame_fold            (frame_fold),
      .frame_profile_first   (frame_profile_first),
      .frame_bin             (frame_bin),
      .sink_done             (sink_done),
      .frame_done            (frame_done),
      .peak_start            (peak_start),
      .peak_fold             (peak_fold),
      .peak_done             (peak_done),
      .result_sent           (result_sent),
      .refused_capture       (refused_capture),
      .refused_late          (refused_late),
      .refused_capture_index (refused_capture_index),
      .refused_capture_dwells(refused_capture_dwells),
      .refused_search        (refused_search),
      .refused_two_codes     (refused_two_codes),
      .refused_bpsk          (refused_bpsk),
      .refused_flip          (refused_flip),
      .refused_slot_a        (refused_slot_a),
      .refused_slot_b        (refused_slot_b),
      .refused_index         (refused_index),
      .refused_centre        (refused_centre),
      .refused_span          (refused_span),
      .refused_dwells        (refused_dwells),
      .result_valid          (result_valid),
      .result_cycles         (result_cycles),
      .run_two_codes         (run_two_codes),
      .run_bpsk              (run_bpsk),
      .run_flip              (run_flip),
      .run_slot_a            (run_slot_a),
      .run_slot_b            (run_slot_b),
      .run_index             (run_index),
      .run_centre            (run_centre),
      .run_span              (run_span),
      .run_dwells            (run_dwells),
      .capture_busy          (capture_busy),
      .search_busy           (search_busy),
      .search_done           (search_done),
      .cmd_refused           (cmd_refused),
      .capture_late          (capture_late),
      .cmd_in_flight         (cmd_in_flight)
  );

  // transform sources, each SOURCE_LATENCY cycles from its start pulse
  wire        snap_out_valid;
  wire [15:0] snap_out_re;
  wire [15:0] snap_out_im;
  wire [15:0] snap_turned_re;
  wire [15:0] snap_turned_im;
  wire        code_out_valid;
  wire [15:0] code_out_re;
  wire [15:0] code_turned_re;
  wire [15:0] code_turned_im;
  wire        mul_out_valid;
  wire [15:0] mul_out_re;
  wire [15:0] mul_out_im;
  wire [15:0] mul_turned_re;
  wire [15:0] mul_turned_im;

  dm_acq_snap #(
      .POINTS(FFT_POINTS),
      .DWELLS(DWELLS),
      .DELAY (SOURCE_LATENCY - SNAP_LATENCY)
  ) u_snap (
      .clk            (clk),
      .rst_n          (rst_n),
      .sample_valid   (sample_valid),
      .sample_i       (sample_i),
      .sample_q       (sample_q),
      .sample_index   (sample_index),
      .capture_go     (capture_go),
      .capture_index  (capture_go_index),
      .capture_dwells (capture_go_dwells),
      .capture_busy   (snap_busy),
      .capture_done   (capture_done),
      .snapshot_valid (snap_valid),
      .snapshot_dwells(snap_dwells),
      .read_start     (snap_start),
      .read_dwell     (snap_dwell),
      .read_rate      (snap_rate),
      .read_final     (snap_final),
      .read_valid     (snap_out_valid),
      .read_re        (snap_out_re),
      .read_im        (snap_out_im),
      .read_turned_re (snap_turned_re),
      .read_turned_im (snap_turned_im),
      .read_end       (snap_read_end)
  );

  dm_acq_code #(
      .POINTS(FFT_POINTS),
      .DELAY (SOURCE_LATENCY - CODE_LATENCY)
  ) u_code (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_start   (code_load),
      .slot_a       (run_slot_a),
      .slot_b       (run_slot_b),
      .two_codes    (run_two_codes),
      .loaded       (code_loaded),
      .m_code_valid (m_code_valid),
      .m_code_ready (m_code_ready),
      .m_code_addr  (m_code_addr),
      .m_code_rvalid(m_code_rvalid),
      .m_code_rdata (m_code_rdata),
      .gen_start    (code_start),
      .gen_code     (code_sel),
      .bpsk         (run_bpsk),
      .out_valid    (code_out_valid),
      .out_re       (code_out_re),
      .out_turned_re(code_turned_re),
      .out_turned_im(code_turned_im)
  );

  dm_acq_mul #(
      .POINTS(FFT_POINTS),
      .DWELLS(DWELLS),
      .DELAY (SOURCE_LATENCY - MUL_LATENCY)
  ) u_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .sink_sync     (fft_out_sync),
      .sink_kind     (frame_kind),
      .sink_dwell    (frame_dwell),
      .sink_code     (frame_code),
      .sink_re       (fft_out_re),
      .sink_im       (fft_out_im),
      .sink_turned_re(fft_turned_re),
      .sink_turned_im(fft_turned_im),
      .src_start     (mul_start),
      .src_dwell     (mul_dwell),
      .src_code      (mul_code),
      .src_bin       (mul_bin),
      .src_pass      (mul_pass),
      .flip          (run_flip),
      .out_valid     (mul_out_valid),
      .out_re        (mul_out_re),
      .out_im        (mul_out_im),
      .out_turned_re (mul_turned_re),
      .out_turned_im (mul_turned_im),
      .sink_done     (sink_done)
  );

  // two transform lanes, held still between searches; inverse frames come
  // only from the spectrum multiplier
  wire [15:0] fft_in_re;
  wire [15:0] fft_in_im;
  wire [15:0] fft_turned_in_re;
  wire [15:0] fft_turned_in_im;

  assign fft_in_re = ({16{snap_out_valid}} & snap_out_re) | ({16{code_out_valid}} & code_out_re) |
      ({16{mul_out_valid}} & mul_out_re);
  assign fft_in_im = ({16{snap_out_valid}} & snap_out_im) | ({16{mul_out_valid}} & mul_out_im);
  assign fft_turned_in_re = ({16{snap_out_valid}} & snap_turned_re) |
      ({16{code_out_valid}} & code_turned_re) | ({16{mul_out_valid}} & mul_turned_re);
  assign fft_turned_in_im = ({16{snap_out_valid}} & snap_turned_im) |
      ({16{code_out_valid}} & code_turned_im) | ({16{mul_out_valid}} & mul_turned_im);

  dm_acq_fft #(
      .POINTS(FFT_POINTS),
      .LANES (2)
  ) u_fft (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (search_busy),
      .fill_we_first (fill_we_first),
      .fill_we_second(fill_we_second),
      .fill_addr     (fill_addr),
      .fill_data     (fill_data),
      .s_sync        (fft_sync),
      .s_inverse     (mul_out_valid),
      .s_re          ({fft_turned_in_re, fft_in_re}),
      .s_im          ({fft_turned_in_im, fft_in_im}),
      .m_sync        (fft_out_sync),
      .m_lane_sync   (fft_lane_sync),
      .m_re          ({fft_turned_re, fft_out_re}),
      .m_im          ({fft_turned_im, fft_out_im})
  );

  // lane syncs are compared by the checker only
  wire unused_lane_sync = ^fft_lane_sync;

  // noncoherent map, delay profile and peaks
  dm_acq_ncoh #(
      .POINTS(FFT_POINTS)
  ) u_ncoh (
      .clk                (clk),
      .rst_n              (rst_n),
      .fft_sync           (fft_out_sync),
      .fft_re             (fft_out_re),
      .fft_im             (fft_out_im),
      .fft_turned_re      (fft_turned_re),
      .fft_turned_im      (fft_turned_im),
      .flip               (run_flip),
      .frame_inverse      (frame_kind == KIND_INVERSE),
      .frame_first        (frame_first),
      .frame_last         (frame_last),
      .frame_odd          (frame_odd),
      .frame_fold         (frame_fold),
      .frame_profile_first(frame_profile_first),
      .frame_bin          (frame_bin),
      .frame_done         (frame_done),
      .peak_read          (peak_read),
      .peak_addr          (peak_addr),
      .peak_rdata         (peak_rdata)
  );

  dm_acq_peak #(
      .POINTS(FFT_POINTS)
  ) u_peak (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (peak_start),
      .fold         (peak_fold),
      .profile_read (peak_read),
      .profile_addr (peak_addr),
      .profile_rdata(peak_rdata),
      .done         (peak_done),
      .peak_value   (peak_value),
      .peak_delay   (peak_delay),
      .peak_bin     (peak_bin),
      .second_value (second_value),
      .second_delay (second_delay),
      .second_bin   (second_bin),
      .mean_power   (mean_power)
  );

  // records
  dm_acq_rec u_rec (
      .clk                (clk),
      .rst_n              (rst_n),
      .capture_refused    (refused_capture),
      .capture_late       (refused_late),
      .capture_index      (refused_capture_index),
      .capture_dwells     (refused_capture_dwells),
      .search_refused     (refused_search),
      .search_two_codes   (refused_two_codes),
      .search_bpsk        (refused_bpsk),
      .search_flip        (refused_flip),
      .search_slot_a      (refused_slot_a),
      .search_slot_b      (refused_slot_b),
      .search_index       (refused_index),
      .search_centre      (refused_centre),
      .search_span        (refused_span),
      .search_dwells      (refused_dwells),
      .result_valid       (result_valid),
      .run_two_codes      (run_two_codes),
      .run_bpsk           (run_bpsk),
      .run_flip           (run_flip),
      .run_slot_a         (run_slot_a),
      .run_slot_b         (run_slot_b),
      .run_index          (run_index),
      .run_centre         (run_centre),
      .run_span           (run_span),
      .run_dwells         (run_dwells),
      .result_peak_value  (peak_value),
      .result_peak_delay  (peak_delay),
      .result_peak_bin    (peak_bin),
      .result_second_value(second_value),
      .result_second_delay(second_delay),
      .result_second_bin  (second_bin),
      .result_mean        (mean_power),
      .result_cycles      (result_cycles),
      .cmd_in_flight      (cmd_in_flight),
      .cmd_hold           (cmd_hold),
      .result_sent        (result_sent),
      .m_rec_valid        (m_rec_valid),
      .m_rec_ready        (m_rec_ready),
      .m_rec_data         (m_rec_data),
      .m_rec_last         (m_rec_last)
  );

endmodule
