module tb_acq_code;

  parameter int POINTS = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic load_start = 1'b0;
  logic [7:0] slot_a;
  logic [7:0] slot_b;
  logic two_codes = 1'b1;
  logic loaded;
  logic m_code_valid;
  logic m_code_ready = 1'b0;
  logic [13:0] m_code_addr;
  logic m_code_rvalid = 1'b0;
  logic [31:0] m_code_rdata = '0;
  logic gen_start = 1'b0;
  logic gen_code = 1'b0;
  logic bpsk = 1'b0;
  logic out_valid;
  logic [15:0] out_re;

  logic [31:0] memory[13824];
  logic [31:0] response[4*POINTS];
  logic [13:0] pending[$];
  string memory_path;
  string out_path;
  int frame = 0;
  int position = 0;

  always #1 clk = !clk;

  dm_acq_code #(
      .POINTS(POINTS),
      .DELAY (2)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_start   (load_start),
      .slot_a       (slot_a),
      .slot_b       (slot_b),
      .two_codes    (two_codes),
      .loaded       (loaded),
      .m_code_valid (m_code_valid),
      .m_code_ready (m_code_ready),
      .m_code_addr  (m_code_addr),
      .m_code_rvalid(m_code_rvalid),
      .m_code_rdata (m_code_rdata),
      .gen_start    (gen_start),
      .gen_code     (gen_code),
      .bpsk         (bpsk),
      .out_valid    (out_valid),
      .out_re       (out_re)
  );

  // code memory with random stalls and a latency of two to five cycles
  int delay = 0;

  always @(posedge clk) begin
    m_code_ready  <= ($urandom_range(0, 3) != 0);
    m_code_rvalid <= 1'b0;
    if (m_code_valid && m_code_ready) pending.push_back(m_code_addr);
    if (delay > 0) begin
      delay <= delay - 1;
    end else if (pending.size() > 0) begin
      m_code_rvalid <= 1'b1;
      m_code_rdata  <= memory[pending.pop_front()];
      delay         <= $urandom_range(0, 3);
    end
  end

  always @(posedge clk) begin
    if (out_valid) begin
      response[frame*POINTS+position] = {16'd0, out_re};
      position = position + 1;
      if (position == POINTS) begin
        position = 0;
        frame = frame + 1;
      end
    end
  end

  task automatic run_frame(input logic code, input logic use_bpsk);
    @(posedge clk);
    gen_start <= 1'b1;
    gen_code  <= code;
    bpsk      <= use_bpsk;
    @(posedge clk);
    gen_start <= 1'b0;
    repeat (POINTS + 20) @(posedge clk);
  endtask

  initial begin
    int a;
    int b;
    if (!$value$plusargs(
            "memory=%s", memory_path
        ) || !$value$plusargs(
            "out=%s", out_path
        ) || !$value$plusargs(
            "slot_a=%d", a
        ) || !$value$plusargs(
            "slot_b=%d", b
        )) begin
      $fatal(1, "need +memory, +out, +slot_a and +slot_b");
    end
    slot_a = a[7:0];
    slot_b = b[7:0];
    $readmemh(memory_path, memory);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_start <= 1'b1;
    @(posedge clk);
    load_start <= 1'b0;
    @(posedge clk);
    wait (loaded);
    run_frame(1'b0, 1'b0);
    run_frame(1'b1, 1'b0);
    run_frame(1'b0, 1'b1);
    run_frame(1'b1, 1'b1);
    $writememh(out_path, response);
    $display("frames out %0d", frame);
    $finish;
  end

endmodule
