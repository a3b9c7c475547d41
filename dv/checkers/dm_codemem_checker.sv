module dm_codemem_checker #(
    parameter ENGINES = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [   ENGINES-1:0] s_eng_valid,
    input logic [   ENGINES-1:0] s_eng_ready,
    input logic [14*ENGINES-1:0] s_eng_addr,
    input logic [   ENGINES-1:0] s_eng_rvalid,
    input logic                  s_acq_valid,
    input logic                  s_acq_ready,
    input logic [          13:0] s_acq_addr,
    input logic                  s_acq_rvalid,
    input logic                  cm_valid,
    input logic                  cm_ready,
    input logic                  cm_write,
    input logic [          13:0] cm_addr,
    input logic [          31:0] cm_wdata,
    input logic                  cm_rvalid
);

  localparam LATENCY = 3;
  localparam BURST_REQUESTS = 16;
  localparam BURST_BOUND = 70;

  default clocking cb @(posedge clk);
  endclocking

  wire [ENGINES-1:0] engine_take = s_eng_valid & s_eng_ready;
  wire acq_take = s_acq_valid && s_acq_ready;
  wire firmware_take = cm_valid && cm_ready;
  wire firmware_read = firmware_take && !cm_write;

  // one access per cycle, engines first, nothing accepted in reset
  a_one_grant :
  assert property ($onehot0({firmware_take, acq_take, engine_take}));

  a_ready_needs_valid :
  assert property ((s_eng_ready & ~s_eng_valid) == '0 && !(s_acq_ready && !s_acq_valid) &&
                   !(cm_ready && !cm_valid));

  a_no_accept_in_reset :
  assert property (!rst_n |-> s_eng_ready == '0 && !s_acq_ready && !cm_ready);

  a_engine_priority :
  assert property (disable iff (!rst_n) (|s_eng_valid) |-> !s_acq_ready && !cm_ready);

  // Every ready is low in reset while the clients' requests still show, so
  // these antecedents take rst_n as sampled for the reset cycle that a
  // one-cycle reset leaves to the attempt at its last edge.
  a_work_conserving :
  assert property (disable iff (!rst_n)
    rst_n && (|s_eng_valid || s_acq_valid || cm_valid) |-> (|engine_take || acq_take || firmware_take));

  // acquisition and firmware alternate when both wait
  logic last_firmware;
  always_ff @(posedge clk) begin
    if (!rst_n) last_firmware <= 1'b0;
    else if (acq_take) last_firmware <= 1'b0;
    else if (firmware_take) last_firmware <= 1'b1;
  end

  a_alternate :
  assert property (disable iff (!rst_n)
    s_eng_valid == '0 && s_acq_valid && cm_valid |-> (firmware_take == !last_firmware));

  // requests are held until taken
  a_firmware_held :
  assert property (disable iff (!rst_n) cm_valid && !cm_ready |=> cm_valid && $stable(
      cm_addr
  ) && $stable(
      cm_write
  ) && $stable(
      cm_wdata
  ));

  a_acq_held :
  assert property (disable iff (!rst_n) rst_n && s_acq_valid && !s_acq_ready |=> s_acq_valid && $stable(
      s_acq_addr
  ));

  // fixed latency, one response per read
  a_acq_latency :
  assert property (disable iff (!rst_n) acq_take |-> ##LATENCY s_acq_rvalid);

  a_acq_response :
  assert property (disable iff (!rst_n) s_acq_rvalid |-> $past(acq_take, LATENCY));

  a_firmware_latency :
  assert property (disable iff (!rst_n) firmware_read |-> ##LATENCY cm_rvalid);

  a_firmware_response :
  assert property (disable iff (!rst_n) cm_rvalid |-> $past(firmware_read, LATENCY));

  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_engine
      logic [7:0] run_age;
      logic [7:0] run_accepts;

      a_engine_held :
      assert property (disable iff (!rst_n)
        rst_n && s_eng_valid[e] && !s_eng_ready[e] |=> s_eng_valid[e] && $stable(
          s_eng_addr[14*e+:14]
      ));

      a_engine_latency :
      assert property (disable iff (!rst_n) engine_take[e] |-> ##LATENCY s_eng_rvalid[e]);

      a_engine_response :
      assert property (disable iff (!rst_n) s_eng_rvalid[e] |-> $past(engine_take[e], LATENCY));

      a_engine_wait :
      assert property (disable iff (!rst_n) rst_n && s_eng_valid[e] |-> ##[0:ENGINES-1] s_eng_ready[e]);

      // age within a run of back-to-back requests at one engine port
      always_ff @(posedge clk) begin
        if (!rst_n || !s_eng_valid[e]) begin
          run_age <= 8'd0;
          run_accepts <= 8'd0;
        end else begin
          run_age <= run_age + 8'd1;
          run_accepts <= run_accepts + {7'd0, engine_take[e]};
        end
      end

      a_engine_pace :
      assert property (disable iff (!rst_n)
        engine_take[e] |-> run_age < ENGINES * (run_accepts + 1));

      // sixteen requests per engine, 64 in all, are answered within the bound
      a_burst_bound :
      assert property (disable iff (!rst_n)
        engine_take[e] && run_accepts == BURST_REQUESTS - 1 |-> run_age + LATENCY < BURST_BOUND);
    end
  endgenerate

  // cover points
  c_engines_together :
  cover property (disable iff (!rst_n) s_eng_valid == {ENGINES{1'b1}});

  c_acq_behind_engines :
  cover property (disable iff (!rst_n) s_acq_valid && !s_acq_ready && s_eng_valid != '0);

  c_firmware_behind_engines :
  cover property (disable iff (!rst_n) cm_valid && !cm_ready && s_eng_valid != '0);

endmodule
