module dm_trk_evt #(
    parameter ENGINES = 4
) (
    input                       clk,
    input                       rst_n,
    input      [   ENGINES-1:0] ev_valid,
    input      [ 5*ENGINES-1:0] ev_channel,
    input      [ 8*ENGINES-1:0] ev_code,
    input      [64*ENGINES-1:0] ev_index,
    input                       lock_push,
    input      [           7:0] lock_code,
    input      [           4:0] lock_channel,
    input      [         319:0] lock_words,
    output                      lock_room,
    output reg [   ENGINES-1:0] overrun,
    output reg                  m_evt_valid,
    input                       m_evt_ready,
    output     [          63:0] m_evt_data,
    output reg                  m_evt_last
);

  `include "dm_defs.vh"

  localparam SOURCES = ENGINES + 1;
  localparam ENGINE_DEPTH = 8;
  localparam LOCK_DEPTH = 4;
  localparam EEW = 77;
  localparam LEW = 333;
  localparam [2:0] LAST_BEAT = 3'd7;

  // engine event fifos
  wire    [EEW*ENGINES-1:0] engine_head_entry;
  wire    [  4*ENGINES-1:0] engine_count;

  // lock event fifo
  reg     [        LEW-1:0] lock_fifo                  [0:LOCK_DEPTH-1];
  reg     [            2:0] lock_count_reg;
  reg     [            1:0] lock_head_reg;
  reg     [            1:0] lock_tail_reg;

  // writer
  reg     [          511:0] record_reg;
  reg     [            2:0] beat_reg;
  reg     [            2:0] source_reg;

  wire    [            7:0] source_ready;
  wire                      writer_free = ~m_evt_valid;
  reg     [            2:0] pick;
  reg                       pick_valid;
  reg     [            3:0] candidate;
  integer                   offset;

  genvar engine;
  generate
    for (engine = 0; engine < 8; engine = engine + 1) begin : g_ready
      if (engine < ENGINES) begin : g_engine
        assign source_ready[engine] = engine_count[4*engine+:4] != 4'd0;
      end else if (engine == ENGINES) begin : g_lock
        assign source_ready[engine] = lock_count_reg != 3'd0;
      end else begin : g_none
        assign source_ready[engine] = 1'b0;
      end
    end
  endgenerate
  assign lock_room = lock_count_reg <= LOCK_DEPTH - 2;

  // round-robin after the last source served
  always @(*) begin
    pick       = 3'd0;
    pick_valid = 1'b0;
    for (offset = SOURCES; offset >= 1; offset = offset - 1) begin
      candidate = {1'b0, source_reg} + offset[3:0];
      if (candidate >= SOURCES[3:0]) begin
        candidate = candidate - SOURCES[3:0];
      end
      if (source_ready[candidate[2:0]]) begin
        pick       = candidate[2:0];
        pick_valid = 1'b1;
      end
    end
  end

  wire take = writer_free & pick_valid;

  // engine fifo push and pop
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_fifo
      reg  [EEW-1:0] fifo                                                 [0:ENGINE_DEPTH-1];
      reg  [    3:0] count_reg;
      reg  [    2:0] head_reg;
      reg  [    2:0] tail_reg;
      wire           push = ev_valid[engine] && count_reg != ENGINE_DEPTH;
      wire           pop = take && pick == engine[2:0];

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg       <= 4'd0;
          head_reg        <= 3'd0;
          tail_reg        <= 3'd0;
          overrun[engine] <= 1'b0;
        end else begin
          overrun[engine] <= ev_valid[engine] && count_reg == ENGINE_DEPTH;
          if (push) begin
            tail_reg <= tail_reg + 3'd1;
          end
          if (pop) begin
            head_reg <= head_reg + 3'd1;
          end
          case ({
            push, pop
          })
            2'b10:   count_reg <= count_reg + 4'd1;
            2'b01:   count_reg <= count_reg - 4'd1;
            default: count_reg <= count_reg;
          endcase
        end
      end

      always @(posedge clk) begin
        if (push) begin
          fifo[tail_reg] <= {
            ev_index[64*engine+:64], ev_channel[5*engine+:5], ev_code[8*engine+:8]
          };
        end
      end

      assign engine_head_entry[EEW*engine+:EEW] = fifo[head_reg];
      assign engine_count[4*engine+:4] = count_reg;
    end
  endgenerate

  // lock fifo push and pop
  wire lock_pop = take && pick == ENGINES[2:0];
  always @(posedge clk) begin
    if (!rst_n) begin
      lock_count_reg <= 3'd0;
      lock_head_reg  <= 2'd0;
      lock_tail_reg  <= 2'd0;
    end else begin
      if (lock_push) begin
        lock_tail_reg <= lock_tail_reg + 2'd1;
      end
      if (lock_pop) begin
        lock_head_reg <= lock_head_reg + 2'd1;
      end
      case ({
        lock_push, lock_pop
      })
        2'b10:   lock_count_reg <= lock_count_reg + 3'd1;
        2'b01:   lock_count_reg <= lock_count_reg - 3'd1;
        default: lock_count_reg <= lock_count_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (lock_push) begin
      lock_fifo[lock_tail_reg] <= {lock_words, lock_channel, lock_code};
    end
  end

  // record assembly
  reg [EEW-1:0] engine_head;
  integer e;
  reg [LEW-1:0] lock_head;
  reg [511:0] record_next;
  always @(*) begin
    engine_head = engine_head_entry[EEW-1:0];
    for (e = 0; e < ENGINES; e = e + 1) begin
      if (pick == e[2:0]) begin
        engine_head = engine_head_entry[EEW*e+:EEW];
      end
    end
    lock_head = lock_fifo[lock_head_reg];
    if (pick == ENGINES[2:0]) begin
      record_next = {
        128'd0,
        lock_head[332:13],
        32'd0,
        3'd0,
        lock_head[12:8],
        lock_head[7:0],
        8'd0,
        4'd0,
        `DM_REC_EVENT
      };
    end else begin
      record_next = {
        384'd0,
        engine_head[76:13],
        32'd0,
        3'd0,
        engine_head[12:8],
        engine_head[7:0],
        8'd0,
        4'd0,
        `DM_REC_EVENT
      };
    end
  end

  wire advance = m_evt_valid && m_evt_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_evt_valid <= 1'b0;
      m_evt_last  <= 1'b0;
      beat_reg    <= 3'd0;
      source_reg  <= 3'd0;
    end else if (take) begin
      m_evt_valid <= 1'b1;
      m_evt_last  <= 1'b0;
      beat_reg    <= 3'd0;
      source_reg  <= pick;
    end else if (advance) begin
      beat_reg   <= beat_reg + 3'd1;
      m_evt_last <= beat_reg == LAST_BEAT - 3'd1;
      if (beat_reg == LAST_BEAT) begin
        m_evt_valid <= 1'b0;
      end
    end
  end

  // The port is driven straight from word 0 of the record, which rotates by one
  // word per beat, so the data leaves from a register.
  always @(posedge clk) begin
    if (take) begin
      record_reg <= record_next;
    end else if (advance) begin
      record_reg <= {record_reg[63:0], record_reg[511:64]};
    end
  end

  assign m_evt_data = record_reg[63:0];

endmodule
