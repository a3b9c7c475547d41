module dm_dma #(
    parameter [3:0] AXI_CACHE = 4'b0011,
    parameter [2:0] AXI_PROT  = 3'b010
) (
    input          clk,
    input          rst_n,
    input          sample_valid,
    input          s_meas_valid,
    output         s_meas_ready,
    input  [ 63:0] s_meas_data,
    input          s_meas_last,
    input          s_dump_valid,
    output         s_dump_ready,
    input  [ 63:0] s_dump_data,
    input          s_dump_last,
    input          s_acq_valid,
    output         s_acq_ready,
    input  [ 63:0] s_acq_data,
    input          s_acq_last,
    input          s_trk_evt_valid,
    output         s_trk_evt_ready,
    input  [ 63:0] s_trk_evt_data,
    input          s_trk_evt_last,
    input          s_time_evt_valid,
    output         s_time_evt_ready,
    input  [ 63:0] s_time_evt_data,
    input          s_time_evt_last,
    input          s_chan_evt_valid,
    output         s_chan_evt_ready,
    input  [ 63:0] s_chan_evt_data,
    input          s_chan_evt_last,
    input  [111:0] ring_base,
    input  [ 19:0] ring_size,
    input  [  3:0] ring_enable,
    input  [  3:0] ring_restart,
    input  [127:0] ring_cons,
    input  [ 63:0] coal_count,
    input  [127:0] coal_time,
    input  [  3:0] coal_clear,
    output [127:0] ring_prod,
    output [127:0] ring_alloc,
    output [127:0] ring_drops,
    output [  3:0] ring_halted,
    output [  3:0] ring_stopped,
    output [127:0] ring_fail,
    output [  7:0] ring_resp,
    output [  3:0] irq_coal_set,
    output [  3:0] irq_halt_set,
    output         m_axi_awvalid,
    input          m_axi_awready,
    output [  3:0] m_axi_awid,
    output [ 39:0] m_axi_awaddr,
    output [  7:0] m_axi_awlen,
    output [  2:0] m_axi_awsize,
    output [  1:0] m_axi_awburst,
    output [  3:0] m_axi_awcache,
    output [  2:0] m_axi_awprot,
    output         m_axi_wvalid,
    input          m_axi_wready,
    output [ 63:0] m_axi_wdata,
    output [  7:0] m_axi_wstrb,
    output         m_axi_wlast,
    input          m_axi_bvalid,
    output         m_axi_bready,
    input  [  3:0] m_axi_bid,
    input  [  1:0] m_axi_bresp
);

  `include "dm_defs.vh"

  localparam QUEUES = 6;
  localparam RINGS = `DM_RINGS;
  localparam Q_MEAS = 0;
  localparam Q_DUMP = 1;
  localparam Q_ACQ = 2;
  localparam Q_TRK_EVT = 3;
  localparam Q_TIME_EVT = 4;
  localparam Q_CHAN_EVT = 5;
  localparam [QUEUES-1:0] QUEUE_FIRST = 1;
  localparam [2:0] LAST_PAIR_ONE_UNIT = 3'd3;
  localparam [2:0] LAST_PAIR_TWO_UNITS = 3'd7;
  localparam [1:0] PAIR_UNIT_END = 2'd3;
  localparam [1:0] SLOT_128_RING = `DM_RING_DUMP;

  localparam [1:0] PAIR_EMPTY = 2'd0;
  localparam [1:0] PAIR_LOW = 2'd1;
  localparam [1:0] PAIR_HIGH = 2'd2;

  reg                      phase_reg;

  wire    [    QUEUES-1:0] queue_record_ready;
  wire    [    QUEUES-1:0] queue_drop;
  wire    [    QUEUES-1:0] queue_take;
  wire    [    QUEUES-1:0] queue_read;
  wire    [128*QUEUES-1:0] queue_read_data;
  wire                     queue_skip;
  wire    [           7:0] pick_ready;
  wire    [     128*8-1:0] read_data_padded;

  wire    [     RINGS-1:0] ring_can_alloc;
  wire    [  16*RINGS-1:0] ring_slot;
  wire    [  32*RINGS-1:0] ring_seq;
  wire    [     RINGS-1:0] ring_drop_flag;
  wire    [     RINGS-1:0] ring_gen;
  wire    [     RINGS-1:0] ring_alloc_pulse;
  wire    [     RINGS-1:0] ring_alloc_drop;
  wire    [   3*RINGS-1:0] ring_queue_drop;
  wire    [     RINGS-1:0] ring_resp_valid;

  reg     [           2:0] rr_reg;
  reg     [           2:0] pick;
  reg                      pick_found;
  integer                  step;
  integer                  candidate;
  wire    [           1:0] pick_ring;
  wire                     pick_ok;
  wire                     decide;

  reg                      busy_reg;
  reg     [           2:0] cur_queue_reg;
  reg     [           1:0] cur_ring_reg;
  reg     [           2:0] cur_pair_reg;
  reg     [          15:0] cur_slot_reg;
  reg     [          31:0] cur_seq_reg;
  reg                      cur_drop_reg;
  reg                      cur_gen_reg;
  reg     [          39:0] rec_addr_reg;
  wire    [          22:0] slot_offset;
  wire    [          27:0] cur_base;
  wire    [           2:0] last_pair;
  wire                     unit_first;
  wire                     w_room;
  wire                     aw_room;
  wire                     read_issue;

  reg                      s1_valid_reg;
  reg     [           2:0] s1_queue_reg;
  reg                      s1_first_reg;
  reg                      s1_unit_first_reg;
  reg                      s1_unit_reg;
  reg                      s1_unit_end_reg;
  reg                      s1_last_unit_reg;
  reg     [           1:0] s1_ring_reg;
  reg                      s1_gen_reg;
  reg     [          31:0] s1_seq_reg;
  reg                      s1_drop_reg;
  wire    [         127:0] s1_data;
  wire    [          63:0] s1_low;

  reg     [           1:0] pair_state_reg;
  reg     [         127:0] pair_data_reg;
  reg                      pair_end_reg;

  wire                     resp_valid;
  wire    [           1:0] resp_ring;
  wire                     resp_gen;
  wire                     resp_last;
  wire    [           1:0] resp_code;

  // queues write in even cycles and read in odd ones
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
    end
  end

  dm_dma_queue #(
      .DEPTH       (64),
      .RECORD_BEATS(8),
      .HOLD        (1),
      .ADDR_W      (5),
      .COUNT_W     (7)
  ) u_meas_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_phase  (phase_reg),
      .s_valid     (s_meas_valid),
      .s_ready     (s_meas_ready),
      .s_data      (s_meas_data),
      .s_last      (s_meas_last),
      .drop        (queue_drop[Q_MEAS]),
      .record_ready(queue_record_ready[Q_MEAS]),
      .take        (queue_take[Q_MEAS]),
      .skip        (queue_skip),
      .read        (queue_read[Q_MEAS]),
      .read_data   (queue_read_data[128*Q_MEAS+:128])
  );

  dm_dma_queue #(
      .DEPTH       (512),
      .RECORD_BEATS(16),
      .HOLD        (0),
      .ADDR_W      (8),
      .COUNT_W     (10)
  ) u_dump_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_phase  (phase_reg),
      .s_valid     (s_dump_valid),
      .s_ready     (s_dump_ready),
      .s_data      (s_dump_data),
      .s_last      (s_dump_last),
      .drop        (queue_drop[Q_DUMP]),
      .record_ready(queue_record_ready[Q_DUMP]),
      .take        (queue_take[Q_DUMP]),
      .skip        (queue_skip),
      .read        (queue_read[Q_DUMP]),
      .read_data   (queue_read_data[128*Q_DUMP+:128])
  );

  dm_dma_queue #(
      .DEPTH       (32),
      .RECORD_BEATS(8),
      .HOLD        (0),
      .ADDR_W      (4),
      .COUNT_W     (6)
  ) u_acq_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_phase  (phase_reg),
      .s_valid     (s_acq_valid),
      .s_ready     (s_acq_ready),
      .s_data      (s_acq_data),
      .s_last      (s_acq_last),
      .drop        (queue_drop[Q_ACQ]),
      .record_ready(queue_record_ready[Q_ACQ]),
      .take        (queue_take[Q_ACQ]),
      .skip        (queue_skip),
      .read        (queue_read[Q_ACQ]),
      .read_data   (queue_read_data[128*Q_ACQ+:128])
  );

  dm_dma_queue #(
      .DEPTH       (512),
      .RECORD_BEATS(8),
      .HOLD        (0),
      .ADDR_W      (8),
      .COUNT_W     (10)
  ) u_trk_evt_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_phase  (phase_reg),
      .s_valid     (s_trk_evt_valid),
      .s_ready     (s_trk_evt_ready),
      .s_data      (s_trk_evt_data),
      .s_last      (s_trk_evt_last),
      .drop        (queue_drop[Q_TRK_EVT]),
      .record_ready(queue_record_ready[Q_TRK_EVT]),
      .take        (queue_take[Q_TRK_EVT]),
      .skip        (queue_skip),
      .read        (queue_read[Q_TRK_EVT]),
      .read_data   (queue_read_data[128*Q_TRK_EVT+:128])
  );

  dm_dma_queue #(
      .DEPTH       (64),
      .RECORD_BEATS(8),
      .HOLD        (0),
      .ADDR_W      (5),
      .COUNT_W     (7)
  ) u_time_evt_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_phase  (phase_reg),
      .s_valid     (s_time_evt_valid),
      .s_ready     (s_time_evt_ready),
      .s_data      (s_time_evt_data),
      .s_last      (s_time_evt_last),
      .drop        (queue_drop[Q_TIME_EVT]),
      .record_ready(queue_record_ready[Q_TIME_EVT]),
      .take        (queue_take[Q_TIME_EVT]),
      .skip        (queue_skip),
      .read        (queue_read[Q_TIME_EVT]),
      .read_data   (queue_read_data[128*Q_TIME_EVT+:128])
  );

  dm_dma_queue #(
      .DEPTH       (512),
      .RECORD_BEATS(8),
      .HOLD        (0),
      .ADDR_W      (8),
      .COUNT_W     (10)
  ) u_chan_evt_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_phase  (phase_reg),
      .s_valid     (s_chan_evt_valid),
      .s_ready     (s_chan_evt_ready),
      .s_data      (s_chan_evt_data),
      .s_last      (s_chan_evt_last),
      .drop        (queue_drop[Q_CHAN_EVT]),
      .record_ready(queue_record_ready[Q_CHAN_EVT]),
      .take        (queue_take[Q_CHAN_EVT]),
      .skip        (queue_skip),
      .read        (queue_read[Q_CHAN_EVT]),
      .read_data   (queue_read_data[128*Q_CHAN_EVT+:128])
  );

  // rings
  assign ring_queue_drop = {
    queue_drop[Q_CHAN_EVT],
    queue_drop[Q_TIME_EVT],
    queue_drop[Q_TRK_EVT],
    2'b00,
    queue_drop[Q_ACQ],
    2'b00,
    queue_drop[Q_DUMP],
    2'b00,
    queue_drop[Q_MEAS]
  };

  genvar r;
  generate
    for (r = 0; r < RINGS; r = r + 1) begin : g_ring
      dm_dma_ring u_ring (
          .clk         (clk),
          .rst_n       (rst_n),
          .sample_valid(sample_valid),
          .ring_size   (ring_size[5*r+:5]),
          .ring_enable (ring_enable[r]),
          .ring_restart(ring_restart[r]),
          .ring_cons   (ring_cons[32*r+:32]),
          .coal_count  (coal_count[16*r+:16]),
          .coal_time   (coal_time[32*r+:32]),
          .coal_clear  (coal_clear[r]),
          .alloc       (ring_alloc_pulse[r]),
          .alloc_drop  (ring_alloc_drop[r]),
          .queue_drop  (ring_queue_drop[3*r+:3]),
          .resp_valid  (ring_resp_valid[r]),
          .resp_gen    (resp_gen),
          .resp_last   (resp_last),
          .resp_code   (resp_code),
          .can_alloc   (ring_can_alloc[r]),
          .slot        (ring_slot[16*r+:16]),
          .seq_number  (ring_seq[32*r+:32]),
          .drop_flag   (ring_drop_flag[r]),
          .generation  (ring_gen[r]),
          .ring_prod   (ring_prod[32*r+:32]),
          .ring_alloc  (ring_alloc[32*r+:32]),
          .ring_drops  (ring_drops[32*r+:32]),
          .ring_halted (ring_halted[r]),
          .ring_stopped(ring_stopped[r]),
          .ring_fail   (ring_fail[32*r+:32]),
          .ring_resp   (ring_resp[2*r+:2]),
          .irq_coal_set(irq_coal_set[r]),
          .irq_halt_set(irq_halt_set[r])
      );

      assign ring_alloc_pulse[r] = decide && pick_ok && pick_ring == r;
      assign ring_alloc_drop[r]  = decide && !pick_ok && pick_ring == r;
      assign ring_resp_valid[r]  = resp_valid && resp_ring == r;
    end
  endgenerate

  // round-robin pick of a whole record
  assign pick_ready = {2'b00, queue_record_ready};

  always @(*) begin
    pick       = rr_reg;
    pick_found = 1'b0;
    for (step = 1; step <= QUEUES; step = step + 1) begin
      candidate = {29'd0, rr_reg} + step;
      if (candidate >= QUEUES) begin
        candidate = candidate - QUEUES;
      end
      if (!pick_found && pick_ready[candidate[2:0]]) begin
        pick       = candidate[2:0];
        pick_found = 1'b1;
      end
    end
  end

  assign pick_ring = (pick >= Q_TRK_EVT) ? `DM_RING_EVENT : pick[1:0];
  assign pick_ok = ring_can_alloc[pick_ring];
  assign decide = !busy_reg && pick_found;
  assign queue_take = decide ? (QUEUE_FIRST << pick) : {QUEUES{1'b0}};
  assign queue_skip = !pick_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= 3'd0;
    end else if (decide) begin
      rr_reg <= pick;
    end
  end

  // current record
  assign last_pair  = (cur_queue_reg == Q_DUMP) ? LAST_PAIR_TWO_UNITS : LAST_PAIR_ONE_UNIT;
  assign unit_first = cur_pair_reg[1:0] == 2'd0;
  assign read_issue = phase_reg && busy_reg && w_room && (aw_room || !unit_first);
  assign queue_read = read_issue ? (QUEUE_FIRST << cur_queue_reg) : {QUEUES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else if (decide && pick_ok) begin
      busy_reg <= 1'b1;
    end else if (read_issue && cur_pair_reg == last_pair) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (decide && pick_ok) begin
      cur_queue_reg <= pick;
      cur_ring_reg  <= pick_ring;
      cur_pair_reg  <= 3'd0;
      cur_slot_reg  <= ring_slot[16*pick_ring+:16];
      cur_seq_reg   <= ring_seq[32*pick_ring+:32];
      cur_drop_reg  <= ring_drop_flag[pick_ring];
      cur_gen_reg   <= ring_gen[pick_ring];
    end else if (read_issue) begin
      cur_pair_reg <= cur_pair_reg + 1'b1;
    end
  end

  // slot address, one cycle after the decision
  assign slot_offset = (cur_ring_reg == SLOT_128_RING) ? {cur_slot_reg, 7'd0} :
      {1'b0, cur_slot_reg, 6'd0};
  assign cur_base = ring_base[28*cur_ring_reg+:28];

  always @(posedge clk) begin
    rec_addr_reg <= {cur_base + {17'd0, slot_offset[22:12]}, slot_offset[11:0]};
  end

  // read stage
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= read_issue;
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      s1_queue_reg      <= cur_queue_reg;
      s1_first_reg      <= cur_pair_reg == 3'd0;
      s1_unit_first_reg <= unit_first;
      s1_unit_reg       <= cur_pair_reg[2];
      s1_unit_end_reg   <= cur_pair_reg[1:0] == PAIR_UNIT_END;
      s1_last_unit_reg  <= cur_queue_reg != Q_DUMP || cur_pair_reg[2];
      s1_ring_reg       <= cur_ring_reg;
      s1_gen_reg        <= cur_gen_reg;
      s1_seq_reg        <= cur_seq_reg;
      s1_drop_reg       <= cur_drop_reg;
    end
  end

  // word 0 gets the sequence number and DROP
  assign read_data_padded = {{(128 * (8 - QUEUES)) {1'b0}}, queue_read_data};
  assign s1_data = read_data_padded[128*s1_queue_reg+:128];
  assign s1_low = s1_first_reg ?
      {s1_seq_reg, s1_data[31:`DM_FLAG_DROP+1], s1_drop_reg, s1_data[`DM_FLAG_DROP-1:0]} :
      s1_data[63:0];

  // beat pair serializer
  always @(posedge clk) begin
    if (!rst_n) begin
      pair_state_reg <= PAIR_EMPTY;
    end else if (s1_valid_reg) begin
      pair_state_reg <= PAIR_LOW;
    end else if (pair_state_reg == PAIR_LOW) begin
      pair_state_reg <= PAIR_HIGH;
    end else begin
      pair_state_reg <= PAIR_EMPTY;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      pair_data_reg <= {s1_data[127:64], s1_low};
      pair_end_reg  <= s1_unit_end_reg;
    end
  end

  dm_dma_axi #(
      .AXI_CACHE(AXI_CACHE),
      .AXI_PROT (AXI_PROT)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_issue   (read_issue),
      .unit_issue   (read_issue && unit_first),
      .w_room       (w_room),
      .aw_room      (aw_room),
      .aw_push      (s1_valid_reg && s1_unit_first_reg),
      .aw_push_addr (rec_addr_reg | {33'd0, s1_unit_reg, 6'd0}),
      .aw_push_ring (s1_ring_reg),
      .aw_push_gen  (s1_gen_reg),
      .aw_push_last (s1_last_unit_reg),
      .w_push       (pair_state_reg != PAIR_EMPTY),
      .w_push_data  ((pair_state_reg == PAIR_LOW) ? pair_data_reg[63:0] : pair_data_reg[127:64]),
      .w_push_last  (pair_state_reg == PAIR_HIGH && pair_end_reg),
      .resp_valid   (resp_valid),
      .resp_ring    (resp_ring),
      .resp_gen     (resp_gen),
      .resp_last    (resp_last),
      .resp_code    (resp_code),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

endmodule
