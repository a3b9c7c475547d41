module dm_acq_code_env (
    input         clk,
    input         rst_n,
    input         load_start,
    input  [ 7:0] slot_a,
    input  [ 7:0] slot_b,
    input         two_codes,
    output        loaded,
    output        m_code_valid,
    input         m_code_ready,
    output [13:0] m_code_addr,
    input         m_code_rvalid,
    input  [31:0] m_code_rdata,
    input         gen_start,
    input         gen_code,
    input         bpsk,
    output        out_valid,
    output [15:0] out_re
);

  // the sequencer starts a replica frame only while its codes are loaded,
  // and the transform input takes the replica only while it is valid
  wire [15:0] replica_re;

  dm_acq_code #(
      .POINTS(16384),
      .DELAY (2)
  ) u_code (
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
      .gen_start    (gen_start && loaded),
      .gen_code     (gen_code),
      .bpsk         (bpsk),
      .out_valid    (out_valid),
      .out_re       (replica_re)
  );

  assign out_re = {16{out_valid}} & replica_re;

endmodule
