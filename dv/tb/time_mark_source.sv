module time_mark_source #(
    parameter int CLOCK_PERIOD = 2222,
    parameter int GUARD = 50
) (
    input  logic clk,
    output logic time_mark
);
  import dm_tb_pkg::*;

  typedef struct {
    longint unsigned cycle;
    int offset;
    real time_cycles;
    longint unsigned first_sample_cycle;
  } mark_t;

  mark_t history[$];

  initial time_mark = 1'b0;

  // the edge comes offset time units after the rising edge that starts
  // at_cycle; the guard keeps it clear of the edges, where the capture cycle
  // would be undecided
  task automatic pulse_at(input longint unsigned at_cycle, input int offset, input int width_cycles);
    mark_t mark;
    if (offset < GUARD) offset = GUARD;
    if (offset > CLOCK_PERIOD - GUARD) offset = CLOCK_PERIOD - GUARD;
    if (cycle >= at_cycle) fail($sformatf("time_mark_source: cycle %0d has passed", at_cycle));
    do @(negedge clk); while (cycle + 1 < at_cycle);
    if (cycle + 1 != at_cycle) fail($sformatf("time_mark_source: missed cycle %0d", at_cycle));
    /* verilator lint_off ZERODLY */
    #(CLOCK_PERIOD / 2 + offset);
    /* verilator lint_on ZERODLY */
    time_mark = 1'b1;
    mark.cycle = at_cycle;
    mark.offset = offset;
    mark.time_cycles = real'(at_cycle) + real'(offset) / real'(CLOCK_PERIOD);
    mark.first_sample_cycle = at_cycle + 1;
    history.push_back(mark);
    repeat (width_cycles) @(posedge clk);
    time_mark = 1'b0;
  endtask

  task automatic pulse_random(input longint unsigned at_cycle, input int width_cycles);
    pulse_at(at_cycle, urandom_range_int(GUARD, CLOCK_PERIOD - GUARD), width_cycles);
  endtask

  // marks every period_cycles plus a fixed random fraction of a cycle
  task automatic periodic(input longint unsigned first_cycle, input int period_cycles, input int count,
                          input int width_cycles);
    int offset = urandom_range_int(GUARD, CLOCK_PERIOD - GUARD);
    for (int k = 0; k < count; k++) begin
      pulse_at(first_cycle + longint'(k) * longint'(period_cycles), offset, width_cycles);
    end
  endtask

endmodule
