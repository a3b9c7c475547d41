// testbench models keep their state in variables updated in program order
/* verilator lint_off BLKSEQ */
module fe_driver (
    input  logic       clk,
    input  logic       rst_n,
    output logic [3:0] fe_i,
    output logic [3:0] fe_q,
    input  logic [5:0] fe_agc_gain
);
  import dm_tb_pkg::*;

  localparam longint SAMPLE_CYCLES = 8;

  int phase;
  int nominal_gain = 32;
  // initialized in their declarations, because a test may call start at time 0
  /* verilator lint_off PROCASSINIT */
  bit armed = 0;
  bit running = 0;
  longint first_cycle;
  longint samples = 0;
  int sample_i;
  int sample_q;

  // sample history for the reference model, indexed by front-end sample number
  int history_i[$];
  int history_q[$];
  longint history_base = 0;
  int history_limit = 1 << 20;
  /* verilator lint_on PROCASSINIT */

  initial begin
    fe_i = 4'd0;
    fe_q = 4'd0;
  end

  // samples change just after every rising edge whose number is phase mod 8;
  // the cycle counter updates after the edge, so this edge is cycle + 1
  task automatic start(input int cycle_phase);
    phase = cycle_phase;
    armed = 1;
    while (!running) @(negedge clk);
  endtask

  always @(posedge clk) begin
    if (armed && !running && ((cycle + 1) % SAMPLE_CYCLES) == longint'(phase)) begin
      running = 1;
      first_cycle = longint'(cycle + 1);
    end
    if (running && ((cycle + 1) % SAMPLE_CYCLES) == longint'(phase)) begin
      if ($isunknown(fe_agc_gain)) begin
        if (rst_n) fail("fe_agc_gain is unknown out of reset");
        fe_next_sample(nominal_gain, sample_i, sample_q);
      end else begin
        fe_next_sample(int'(fe_agc_gain), sample_i, sample_q);
      end
      fe_i <= 4'(sample_i);
      fe_q <= 4'(sample_q);
      history_i.push_back(sample_i);
      history_q.push_back(sample_q);
      if (history_i.size() > history_limit) begin
        void'(history_i.pop_front());
        void'(history_q.pop_front());
        history_base++;
      end
      samples++;
    end
  end

  // number of the edge after which sample n is on the pins
  function automatic longint sample_cycle(input longint n);
    return first_cycle + n * SAMPLE_CYCLES;
  endfunction

  function automatic bit sample_at(input longint n, output int value_i, output int value_q);
    if (n < history_base || n >= history_base + longint'(history_i.size())) return 0;
    value_i = history_i[n-history_base];
    value_q = history_q[n-history_base];
    return 1;
  endfunction

endmodule
