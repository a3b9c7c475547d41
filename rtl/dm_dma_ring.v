module dm_dma_ring (
    input         clk,
    input         rst_n,
    input         sample_valid,
    input  [ 4:0] ring_size,
    input         ring_enable,
    input         ring_restart,
    input  [31:0] ring_cons,
    input  [15:0] coal_count,
    input  [31:0] coal_time,
    input         coal_clear,
    input         alloc,
    input         alloc_drop,
    input  [ 2:0] queue_drop,
    input         resp_valid,
    input         resp_gen,
    input         resp_last,
    input  [ 1:0] resp_code,
    output        can_alloc,
    output [15:0] slot,
    output [31:0] seq_number,
    output        drop_flag,
    output        generation,
    output [31:0] ring_prod,
    output [31:0] ring_alloc,
    output [31:0] ring_drops,
    output        ring_halted,
    output        ring_stopped,
    output [31:0] ring_fail,
    output [ 1:0] ring_resp,
    output        irq_coal_set,
    output        irq_halt_set
);

  localparam INFLIGHT_W = 5;
  localparam [4:0] SIZE_MAX = 5'd16;

  reg  [          15:0] mask_reg;
  reg  [          31:0] diff_reg;
  reg                   room_reg;
  reg  [          31:0] alloc_reg;
  reg  [          31:0] prod_reg;
  reg  [          31:0] sequence_reg;
  reg  [          31:0] drops_reg;
  reg  [           2:0] drop_step_reg;
  reg                   pending_reg;
  reg                   halted_reg;
  reg                   generation_reg;
  reg  [          31:0] fail_reg;
  reg  [           1:0] resp_reg;
  reg                   halt_set_reg;
  reg  [INFLIGHT_W-1:0] inflight_reg;
  reg  [INFLIGHT_W-1:0] inflight_next;
  reg  [          15:0] coal_count_reg;
  reg  [          31:0] coal_timer_reg;
  reg                   coal_fired_reg;
  reg                   coal_set_reg;

  wire [           4:0] size_clamped;
  wire                  current;
  wire                  error;
  wire                  fail_now;
  wire                  publish;
  wire                  lost;
  wire [           2:0] drop_step;
  wire                  count_hit;
  wire                  time_hit;
  wire                  coal_set_next;

  // fullness, two stages
  assign size_clamped = (ring_size > SIZE_MAX) ? SIZE_MAX : ring_size;

  always @(posedge clk) begin
    mask_reg <= ~(16'hffff << size_clamped);
    diff_reg <= alloc_reg - ring_cons;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      room_reg <= 1'b0;
    end else begin
      room_reg <= (diff_reg & ~{16'h0000, mask_reg}) == 32'h0000_0000;
    end
  end

  assign can_alloc = ring_enable && !halted_reg && room_reg;
  assign slot = alloc_reg[15:0] & mask_reg;
  assign seq_number = sequence_reg;
  assign drop_flag = pending_reg;
  assign generation = generation_reg;

  // responses
  assign current = resp_gen == generation_reg;
  assign error = resp_code[1];
  assign fail_now = resp_valid && current && error;
  assign publish = resp_valid && current && !error && resp_last;
  assign lost = resp_valid && resp_last && !(current && !error);

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg      <= 32'h0000_0000;
      prod_reg       <= 32'h0000_0000;
      sequence_reg   <= 32'h0000_0000;
      halted_reg     <= 1'b0;
      generation_reg <= 1'b0;
      fail_reg       <= 32'h0000_0000;
      resp_reg       <= 2'b00;
      halt_set_reg   <= 1'b0;
      pending_reg    <= 1'b0;
    end else begin
      if (fail_now) begin
        alloc_reg <= prod_reg;
      end else if (alloc) begin
        alloc_reg <= alloc_reg + 1'b1;
      end
      if (alloc) begin
        sequence_reg <= sequence_reg + 1'b1;
      end
      if (publish) begin
        prod_reg <= prod_reg + 1'b1;
      end
      if (fail_now) begin
        halted_reg     <= 1'b1;
        generation_reg <= !generation_reg;
        fail_reg       <= prod_reg;
        resp_reg       <= resp_code;
      end else if (ring_restart) begin
        halted_reg <= 1'b0;
      end
      halt_set_reg <= fail_now;
      pending_reg  <= (pending_reg && !alloc) || alloc_drop || (|queue_drop) || fail_now;
    end
  end

  // drop counter
  assign drop_step = {2'b00, queue_drop[0]} + {2'b00, queue_drop[1]} + {2'b00, queue_drop[2]} +
      {2'b00, alloc_drop} + {2'b00, lost};

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_step_reg <= 3'd0;
      drops_reg     <= 32'h0000_0000;
    end else begin
      drop_step_reg <= drop_step;
      drops_reg     <= drops_reg + {29'h0000_0000, drop_step_reg};
    end
  end

  // records allocated and not yet answered
  always @(*) begin
    inflight_next = inflight_reg;
    if (alloc && !(resp_valid && resp_last)) begin
      inflight_next = inflight_reg + 1'b1;
    end else if (!alloc && resp_valid && resp_last) begin
      inflight_next = inflight_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {INFLIGHT_W{1'b0}};
    end else begin
      inflight_reg <= inflight_next;
    end
  end

  // interrupt coalescing
  assign count_hit = coal_count != 16'h0000 && coal_count_reg >= coal_count;
  assign time_hit = coal_time != 32'h0000_0000 && coal_count_reg != 16'h0000 &&
      coal_timer_reg >= coal_time;
  assign coal_set_next = !coal_clear && !coal_fired_reg && (count_hit || time_hit);

  always @(posedge clk) begin
    if (!rst_n) begin
      coal_count_reg <= 16'h0000;
      coal_timer_reg <= 32'h0000_0000;
      coal_fired_reg <= 1'b0;
      coal_set_reg   <= 1'b0;
    end else begin
      if (coal_clear) begin
        coal_count_reg <= {15'h0000, publish};
      end else if (publish && coal_count_reg != 16'hffff) begin
        coal_count_reg <= coal_count_reg + 1'b1;
      end
      if (coal_clear || coal_count_reg == 16'h0000) begin
        coal_timer_reg <= 32'h0000_0000;
      end else if (sample_valid && coal_timer_reg != 32'hffff_ffff) begin
        coal_timer_reg <= coal_timer_reg + 1'b1;
      end
      coal_fired_reg <= !coal_clear && (coal_fired_reg || coal_set_next);
      coal_set_reg   <= coal_set_next;
    end
  end

  assign ring_prod    = prod_reg;
  assign ring_alloc   = alloc_reg;
  assign ring_drops   = drops_reg;
  assign ring_halted  = halted_reg;
  assign ring_stopped = !ring_enable && inflight_reg == {INFLIGHT_W{1'b0}};
  assign ring_fail    = fail_reg;
  assign ring_resp    = resp_reg;
  assign irq_coal_set = coal_set_reg;
  assign irq_halt_set = halt_set_reg;

endmodule
