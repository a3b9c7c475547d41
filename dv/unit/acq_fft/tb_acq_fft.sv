module tb_acq_fft;

  parameter int POINTS = 4096;
  parameter int FRAMES = 6;
  parameter int GAP_AFTER = 3;

  localparam int FILL_WIDTH = $clog2(POINTS / 8);
  localparam int GAP = 2 * POINTS + 37;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fill_we_first;
  logic fill_we_second;
  logic [FILL_WIDTH-1:0] fill_addr;
  logic [31:0] fill_data;
  logic ready;
  logic run = 1'b1;
  logic s_sync = 1'b0;
  logic s_inverse = 1'b0;
  logic [15:0] s_re = '0;
  logic [15:0] s_im = '0;
  logic m_sync;
  logic [15:0] m_re;
  logic [15:0] m_im;

  logic [31:0] stimulus[FRAMES*POINTS];
  logic [31:0] inverse[FRAMES];
  logic [31:0] response[FRAMES*POINTS];
  string in_path;
  string out_path;
  string flag_path;
  int frames_out = 0;
  int position = -1;
  longint cycles = 0;

  always #1 clk = !clk;

  dm_acq_twiddle #(
      .POINTS(POINTS)
  ) u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill_we_first (fill_we_first),
      .fill_we_second(fill_we_second),
      .fill_addr     (fill_addr),
      .fill_data     (fill_data),
      .ready         (ready)
  );

  dm_acq_fft #(
      .POINTS(POINTS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .fill_we_first (fill_we_first),
      .fill_we_second(fill_we_second),
      .fill_addr     (fill_addr),
      .fill_data     (fill_data),
      .s_sync        (s_sync),
      .s_inverse     (s_inverse),
      .s_re          (s_re),
      .s_im          (s_im),
      .m_sync        (m_sync),
      .m_re          (m_re),
      .m_im          (m_im)
  );

  // output capture in output order
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (m_sync) begin
      if (position >= 0 && position < POINTS) $error("output sync after %0d samples", position);
      position = 0;
    end
    if (position >= 0 && position < POINTS) begin
      if (frames_out < FRAMES) response[frames_out*POINTS+position] = {m_re, m_im};
      position = position + 1;
      if (position == POINTS) frames_out = frames_out + 1;
    end
  end

  initial begin
    if (!$value$plusargs(
            "in=%s", in_path
        ) || !$value$plusargs(
            "out=%s", out_path
        ) || !$value$plusargs(
            "flags=%s", flag_path
        )) begin
      $fatal(1, "need +in, +out and +flags");
    end
    $readmemh(in_path, stimulus);
    $readmemh(flag_path, inverse);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    wait (ready);
    @(posedge clk);
    for (int frame = 0; frame < FRAMES; frame++) begin
      // the transform stops for part of the gap, after it has drained
      if (frame == GAP_AFTER) begin
        repeat (2 * POINTS) @(posedge clk);
        run <= 1'b0;
        repeat (GAP - 2 * POINTS) @(posedge clk);
        run <= 1'b1;
      end
      for (int n = 0; n < POINTS; n++) begin
        s_sync    <= (n == 0);
        s_inverse <= inverse[frame][0];
        s_re      <= stimulus[frame*POINTS+n][31:16];
        s_im      <= stimulus[frame*POINTS+n][15:0];
        @(posedge clk);
      end
    end
    s_sync <= 1'b0;
    s_re   <= '0;
    s_im   <= '0;
    repeat (3 * POINTS) @(posedge clk);
    if (frames_out != FRAMES) $error("%0d of %0d frames came out", frames_out, FRAMES);
    $writememh(out_path, response);
    $display("frames out %0d, cycles %0d", frames_out, cycles);
    $finish;
  end

endmodule
