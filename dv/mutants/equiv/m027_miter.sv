module m027_miter (
    input logic        clk,
    input logic        rst_n,
    input logic        load_start,
    input logic [ 7:0] slot_a,
    input logic [ 7:0] slot_b,
    input logic        two_codes,
    input logic        m_code_ready,
    input logic        m_code_rvalid,
    input logic [31:0] m_code_rdata,
    input logic        gen_start,
    input logic        gen_code,
    input logic        bpsk
);
  localparam logic [44:0] RATE = 45'd312749975;
  localparam logic [44:0] STEP = 45'd83532354;
  localparam logic [28:0] EDGE = 29'd229217621;

  logic        gold_loaded, gate_loaded, gold_valid, gate_valid, gold_out_valid, gate_out_valid;
  logic [13:0] gold_addr, gate_addr;
  logic [15:0] gold_re, gate_re, gold_turned_re, gate_turned_re, gold_turned_im, gate_turned_im;

  dm_acq_code #(
      .POINTS(16384),
      .DELAY (0)
  ) gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_start   (load_start),
      .slot_a       (slot_a),
      .slot_b       (slot_b),
      .two_codes    (two_codes),
      .loaded       (gold_loaded),
      .m_code_valid (gold_valid),
      .m_code_ready (m_code_ready),
      .m_code_addr  (gold_addr),
      .m_code_rvalid(m_code_rvalid),
      .m_code_rdata (m_code_rdata),
      .gen_start    (gen_start),
      .gen_code     (gen_code),
      .bpsk         (bpsk),
      .out_valid    (gold_out_valid),
      .out_re       (gold_re),
      .out_turned_re(gold_turned_re),
      .out_turned_im(gold_turned_im)
  );

  dm_acq_code_gate #(
      .POINTS(16384),
      .DELAY (0)
  ) gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_start   (load_start),
      .slot_a       (slot_a),
      .slot_b       (slot_b),
      .two_codes    (two_codes),
      .loaded       (gate_loaded),
      .m_code_valid (gate_valid),
      .m_code_ready (m_code_ready),
      .m_code_addr  (gate_addr),
      .m_code_rvalid(m_code_rvalid),
      .m_code_rdata (m_code_rdata),
      .gen_start    (gen_start),
      .gen_code     (gen_code),
      .bpsk         (bpsk),
      .out_valid    (gate_out_valid),
      .out_re       (gate_re),
      .out_turned_re(gate_turned_re),
      .out_turned_im(gate_turned_im)
  );

  // The gold and the mutant copy keep every register and RAM word equal but
  // the replica phase, which the mutant keeps one step ahead. The phase after
  // s steps from a start is s PHASE_LONG mod RATE, which never equals
  // PHASE_SHORT - 1 within a frame, so both copies compare alike.

  // steps of the gold phase since the last start
  logic        seen_start;
  logic [14:0] steps;

  always_ff @(posedge clk) begin
    if (gen_start) begin
      seen_start <= 1'b1;
      steps      <= 15'd0;
    end else if (gold.active_reg) begin
      steps <= steps + 15'd1;
    end
  end

  logic [44:0] stepped;
  assign stepped = ({30'd0, steps} * STEP) % RATE;

  integer i;

  always_comb begin
    begin : compare
      assert (gold_loaded == gate_loaded);
      assert (gold_valid == gate_valid);
      assert (gold_addr == gate_addr);
      assert (gold_out_valid == gate_out_valid);
      assert (gold_re == gate_re);
      assert (gold_turned_re == gate_turned_re);
      assert (gold_turned_im == gate_turned_im);
      assert (gold.active_reg == gate.active_reg);
      assert (gold.addr_reg == gate.addr_reg);
      assert (gold.angle_reg == gate.angle_reg);
      assert (gold.bpsk_reg == gate.bpsk_reg);
      assert (gold.code_reg == gate.code_reg);
      assert (gold.count_reg == gate.count_reg);
      assert (gold.distance_reg == gate.distance_reg);
      assert (gold.g_stream[0].bit_reg == gate.g_stream[0].bit_reg);
      assert (gold.g_stream[0].chip_cur_reg == gate.g_stream[0].chip_cur_reg);
      assert (gold.g_stream[0].chip_index_reg == gate.g_stream[0].chip_index_reg);
      assert (gold.g_stream[0].chip_next_reg == gate.g_stream[0].chip_next_reg);
      assert (gold.g_stream[0].fetch_reg == gate.g_stream[0].fetch_reg);
      assert (gold.g_stream[0].next_word_reg == gate.g_stream[0].next_word_reg);
      assert (gold.g_stream[0].prime_step_reg == gate.g_stream[0].prime_step_reg);
      assert (gold.g_stream[0].priming_reg == gate.g_stream[0].priming_reg);
      assert (gold.g_stream[0].u_buffer.u_model.rdata_reg == gate.g_stream[0].u_buffer.u_model.rdata_reg);
      assert (gold.g_stream[0].word_index_reg == gate.g_stream[0].word_index_reg);
      assert (gold.g_stream[0].word_reg == gate.g_stream[0].word_reg);
      assert (gold.g_stream[1].bit_reg == gate.g_stream[1].bit_reg);
      assert (gold.g_stream[1].chip_cur_reg == gate.g_stream[1].chip_cur_reg);
      assert (gold.g_stream[1].chip_index_reg == gate.g_stream[1].chip_index_reg);
      assert (gold.g_stream[1].chip_next_reg == gate.g_stream[1].chip_next_reg);
      assert (gold.g_stream[1].fetch_reg == gate.g_stream[1].fetch_reg);
      assert (gold.g_stream[1].next_word_reg == gate.g_stream[1].next_word_reg);
      assert (gold.g_stream[1].prime_step_reg == gate.g_stream[1].prime_step_reg);
      assert (gold.g_stream[1].priming_reg == gate.g_stream[1].priming_reg);
      assert (gold.g_stream[1].u_buffer.u_model.rdata_reg == gate.g_stream[1].u_buffer.u_model.rdata_reg);
      assert (gold.g_stream[1].word_index_reg == gate.g_stream[1].word_index_reg);
      assert (gold.g_stream[1].word_reg == gate.g_stream[1].word_reg);
      assert (gold.half_reg == gate.half_reg);
      assert (gold.loaded_reg == gate.loaded_reg);
      assert (gold.loading_reg == gate.loading_reg);
      assert (gold.out_re_reg == gate.out_re_reg);
      assert (gold.out_valid_reg == gate.out_valid_reg);
      assert (gold.pipe_rest_reg == gate.pipe_rest_reg);
      assert (gold.prime_all_reg == gate.prime_all_reg);
      assert (gold.product_reg == gate.product_reg);
      assert (gold.request_reg == gate.request_reg);
      assert (gold.response_reg == gate.response_reg);
      assert (gold.rest_reg == gate.rest_reg);
      assert (gold.settling_reg == gate.settling_reg);
      assert (gold.short_reg == gate.short_reg);
      assert (gold.slot_a_reg == gate.slot_a_reg);
      assert (gold.slot_b_reg == gate.slot_b_reg);
      assert (gold.two_reg == gate.two_reg);
      assert (gold.u_rotate.angle_reg == gate.u_rotate.angle_reg);
      assert (gold.u_rotate.cos_reg == gate.u_rotate.cos_reg);
      assert (gold.u_rotate.out_im_reg == gate.u_rotate.out_im_reg);
      assert (gold.u_rotate.out_re_reg == gate.u_rotate.out_re_reg);
      assert (gold.u_rotate.quadrant_reg == gate.u_rotate.quadrant_reg);
      assert (gold.u_rotate.rot_im_reg == gate.u_rotate.rot_im_reg);
      assert (gold.u_rotate.rot_re_reg == gate.u_rotate.rot_re_reg);
      assert (gold.u_rotate.sin_reg == gate.u_rotate.sin_reg);
      assert (gold.u_rotate.sine_a_reg == gate.u_rotate.sine_a_reg);
      assert (gold.u_rotate.sine_b_reg == gate.u_rotate.sine_b_reg);
      assert (gold.u_rotate.xc_reg == gate.u_rotate.xc_reg);
      assert (gold.u_rotate.xs_reg == gate.u_rotate.xs_reg);
      assert (gold.u_rotate.yc_reg == gate.u_rotate.yc_reg);
      assert (gold.u_rotate.ys_reg == gate.u_rotate.ys_reg);
      assert (gold.valid_reg == gate.valid_reg);
      assert (gold.value_reg == gate.value_reg);
      assert (gold.late_re_reg[1] == gate.late_re_reg[1]);
      assert (gold.late_re_reg[2] == gate.late_re_reg[2]);
      assert (gold.pipe_cross_reg[1] == gate.pipe_cross_reg[1]);
      assert (gold.pipe_cross_reg[2] == gate.pipe_cross_reg[2]);
      assert (gold.pipe_cross_reg[3] == gate.pipe_cross_reg[3]);
      assert (gold.pipe_long_reg[1] == gate.pipe_long_reg[1]);
      assert (gold.pipe_long_reg[2] == gate.pipe_long_reg[2]);
      assert (gold.pipe_long_reg[3] == gate.pipe_long_reg[3]);
      assert (gold.pipe_valid_reg[1] == gate.pipe_valid_reg[1]);
      assert (gold.pipe_valid_reg[2] == gate.pipe_valid_reg[2]);
      assert (gold.pipe_valid_reg[3] == gate.pipe_valid_reg[3]);
      assert (gold.pipe_valid_reg[4] == gate.pipe_valid_reg[4]);
      assert (gold.pipe_valid_reg[5] == gate.pipe_valid_reg[5]);
      assert (gold.pipe_valid_reg[6] == gate.pipe_valid_reg[6]);
      assert (gold.sign_a_reg[1] == gate.sign_a_reg[1]);
      assert (gold.sign_a_reg[2] == gate.sign_a_reg[2]);
      assert (gold.sign_a_reg[3] == gate.sign_a_reg[3]);
      assert (gold.sign_b_reg[1] == gate.sign_b_reg[1]);
      assert (gold.sign_b_reg[2] == gate.sign_b_reg[2]);
      assert (gold.sign_b_reg[3] == gate.sign_b_reg[3]);
      for (i = 0; i < 128; i = i + 1) begin
        assert (gold.g_stream[0].u_buffer.u_model.g_row[0].g_words.mem_reg[i] == gate.g_stream[0].u_buffer.u_model.g_row[0].g_words.mem_reg[i]);
        assert (gold.g_stream[1].u_buffer.u_model.g_row[0].g_words.mem_reg[i] == gate.g_stream[1].u_buffer.u_model.g_row[0].g_words.mem_reg[i]);
      end
      if (!seen_start) begin
        assert (gold.phase_reg == 29'd0 && gate.phase_reg == 29'd0);
        assert (!gold.active_reg && steps == 15'd0);
      end else begin
        assert (gate.phase_reg == gold.phase_reg + 29'd1);
        assert ({16'd0, gold.phase_reg} == stepped);
        assert (steps <= 15'd16384);
        assert (gold.phase_reg != EDGE - 29'd1);
      end
      if (gold.active_reg) begin
        assert (steps == {1'b0, gold.count_reg});
      end
    end
  end
endmodule
