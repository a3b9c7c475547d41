module dm_acq_code_phase_lemma #(
    parameter int POINTS = 16384
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      active,
    input logic [$clog2(POINTS)-1:0] count,
    input logic [              28:0] phase
);
  localparam logic [44:0] RATE = 45'd312749975;
  localparam logic [44:0] STEP = 45'd83532354;
  localparam logic [28:0] EDGE = 29'd229217621;

  logic [44:0] expected;
  assign expected = ({{(45 - $clog2(POINTS)) {1'b0}}, count} * STEP) % RATE;

  // the proof starts in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // the phase of count c is c PHASE_LONG mod RATE, so it never takes the one
  // value, PHASE_SHORT - 1, at which a start one step late changes the
  // interval compare of m027
  always_ff @(posedge clk) begin
    if (started && active) begin
      assert ({16'd0, phase} == expected);
      assert (phase != EDGE - 29'd1);
    end
  end
endmodule

bind dm_acq_code dm_acq_code_phase_lemma #(
    .POINTS(POINTS)
) u_phase_lemma (
    .clk   (clk),
    .rst_n (rst_n),
    .active(active_reg),
    .count (count_reg),
    .phase (phase_reg)
);
