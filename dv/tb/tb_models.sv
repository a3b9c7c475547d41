// testbench models keep their state in variables updated in program order
/* verilator lint_off BLKSEQ */
module tb_models;
  import dm_tb_pkg::*;

  import "DPI-C" function int fe_check(input longint seed);
  import "DPI-C" function int model_check(input longint seed);

  localparam int CLOCK_PERIOD = 2222;
  localparam int RUN_SAMPLES = 4000;

  logic clk;
  logic rst_n;
  logic [3:0] fe_i;
  logic [3:0] fe_q;
  logic [5:0] fe_agc_gain;

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    fe_agc_gain = 6'd32;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // the driver is the unit under test here
  fe_driver dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .fe_i       (fe_i),
      .fe_q       (fe_q),
      .fe_agc_gain(fe_agc_gain)
  );

  int seed;
  string cases_dir;
  int failed;
  int phase;
  int changes;
  logic [3:0] last_i;
  logic [3:0] last_q;

  // pins change only in the drawn phase and carry the recorded sample
  always @(negedge clk) begin
    int value_i;
    int value_q;
    longint number;
    if (dut.running) begin
      if ({fe_i, fe_q} !== {last_i, last_q}) begin
        if (((cycle - longint'(phase)) % 8) != 0) fail($sformatf("front end changed at cycle %0d", cycle));
        changes++;
      end
      number = (longint'(cycle) - dut.first_cycle) / 8;
      if (!dut.sample_at(number, value_i, value_q)) fail($sformatf("sample %0d not recorded", number));
      if (int'($signed(fe_i)) != value_i || int'($signed(fe_q)) != value_q) fail($sformatf("sample %0d differs from its record", number));
    end
    last_i = fe_i;
    last_q = fe_q;
  end

  initial begin
    seed = plusarg_int("seed", 1);
    cases_dir = plusarg_string("cases", "dv/tests/cases");
    void'($urandom(seed));
    if (fe_load_codes({cases_dir, "/standin_codes.hex"}) < 0) fail("stand-in codes not loaded");
    if (fe_load_secondary({cases_dir, "/standin_secondary.hex"}) < 0) fail("secondary codes not loaded");
    failed = fe_check(longint'(seed));
    if (failed != 0) fail($sformatf("%0d front-end model checks failed", failed));
    failed = model_check(longint'(seed));
    if (failed != 0) fail($sformatf("%0d closed-loop reference model checks failed", failed));

    void'(fe_init(longint'(seed)));
    fe_set_front(2.5, 32, 0.5, 0.0, 0.0, 0);
    void'(fe_add_e1(1, 51, 0, 45.0, 100.0, 1000.0, 0.0, 0.0));
    phase = urandom_range_int(0, 7);
    repeat (5) @(posedge clk);
    dut.start(phase);
    repeat (RUN_SAMPLES * 8) @(posedge clk);
    if (changes < RUN_SAMPLES / 2) fail($sformatf("only %0d input changes in %0d samples", changes, RUN_SAMPLES));
    pass();
    $finish;
  end

endmodule
