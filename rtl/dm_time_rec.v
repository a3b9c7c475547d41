module dm_time_rec #(
    parameter ENGINES = 4
) (
    input                        clk,
    input                        rst_n,
    input                        accept,
    input                        drop,
    input      [           63:0] epoch_index,
    input      [           31:0] epoch_number,
    input      [           15:0] dropped_count,
    input      [           25:0] period,
    input      [128*ENGINES-1:0] trk_status,
    input                        front_end_enable,
    input      [            6:0] front_end_flags,
    input      [          383:0] front_end_words,
    input      [    ENGINES-1:0] latch_valid,
    // only the channel within the engine and the stored state bits are used
    // verilator lint_off UNUSEDSIGNAL
    input      [  5*ENGINES-1:0] latch_channel,
    input      [256*ENGINES-1:0] latch_data,
    // verilator lint_on UNUSEDSIGNAL
    output                       other_free,
    output                       busy,
    output reg                   m_rec_valid,
    input                        m_rec_ready,
    output reg [           63:0] m_rec_data,
    output reg                   m_rec_last
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8 * ENGINES;
  localparam [4:0] LAST_CHANNEL = CHANNELS[4:0] - 5'd1;
  localparam STATE_BITS = 194;
  localparam STATUS_W = 16;
  localparam ENTRY_W = STATE_BITS + STATUS_W;
  localparam PERIOD_W = 26;
  localparam FLAGS_W = 7;
  localparam WORDS_W = 384;
  localparam [3:0] BEATS_PER_ENGINE = 4'd8;

  // front-end record header
  localparam FLAG_FIRST = 10;
  localparam SOURCE_FIRST = 16;

  localparam [1:0] BANK_FREE = 2'd0;
  localparam [1:0] BANK_FILLING = 2'd1;
  localparam [1:0] BANK_FULL = 2'd2;

  localparam [2:0] WRITER_IDLE = 3'd0;
  localparam [2:0] WRITER_READ = 3'd1;
  localparam [2:0] WRITER_WAIT = 3'd2;
  localparam [2:0] WRITER_SEND = 3'd3;
  localparam [2:0] WRITER_FINISH = 3'd4;

  // latch banks
  reg [1:0] bank_state_reg[0:1];
  reg fill_bank_reg;
  reg drain_bank_reg;
  reg [3:0] beats_reg[0:ENGINES-1];
  reg [128*ENGINES-1:0] status_reg;
  reg [63:0] meta_index_reg[0:1];
  reg [31:0] meta_number_reg[0:1];
  reg [15:0] meta_dropped_reg[0:1];
  reg [PERIOD_W-1:0] meta_period_reg[0:1];
  reg drop_flag_reg;

  // front-end record of each bank
  reg accept_reg;
  reg front_enable_reg[0:1];
  reg [FLAGS_W-1:0] front_flags_reg[0:1];
  reg [WORDS_W-1:0] front_words_reg[0:1];

  // record writer
  reg [2:0] writer_reg;
  reg [4:0] channel_reg;
  reg front_reg;
  reg [2:0] beat_reg;
  reg [ENTRY_W-1:0] entry_reg;
  reg [ENTRY_W-1:0] read_entry;

  reg [63:0] word;
  reg [63:0] front_word;
  reg all_beats;

  wire other_bank = ~fill_bank_reg;
  wire filling = (bank_state_reg[fill_bank_reg] == BANK_FILLING);
  wire load_beat = (writer_reg == WRITER_SEND) && (!m_rec_valid || m_rec_ready);
  wire drain_done = (writer_reg == WRITER_FINISH) && m_rec_valid && m_rec_ready;
  wire [1:0] read_engine = channel_reg[4:3];
  wire [ENGINES*ENTRY_W-1:0] rdata_bank0;
  wire [ENGINES*ENTRY_W-1:0] rdata_bank1;

  integer e;

  assign other_free = (bank_state_reg[other_bank] == BANK_FREE);
  assign busy = (bank_state_reg[0] != BANK_FREE) || (bank_state_reg[1] != BANK_FREE);

  // bank hand-over and drop flag
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_state_reg[0] <= BANK_FREE;
      bank_state_reg[1] <= BANK_FREE;
      fill_bank_reg <= 1'b1;
      drain_bank_reg <= 1'b0;
      drop_flag_reg <= 1'b0;
      accept_reg <= 1'b0;
      front_enable_reg[0] <= 1'b0;
      front_enable_reg[1] <= 1'b0;
      for (e = 0; e < ENGINES; e = e + 1) begin
        beats_reg[e] <= 4'd0;
      end
    end else begin
      if (load_beat && beat_reg == 3'd0) begin
        drop_flag_reg <= 1'b0;
      end

      // RECORD of the epoch sample, shown by dm_ifm in the cycle after the
      // decision
      accept_reg <= accept;
      if (accept_reg) begin
        front_enable_reg[fill_bank_reg] <= front_end_enable;
      end
      if (drop) begin
        drop_flag_reg <= 1'b1;
      end
      if (accept) begin
        fill_bank_reg <= other_bank;
        bank_state_reg[other_bank] <= BANK_FILLING;
        for (e = 0; e < ENGINES; e = e + 1) begin
          beats_reg[e] <= 4'd0;
        end
      end else if (filling && !drop) begin
        for (e = 0; e < ENGINES; e = e + 1) begin
          if (latch_valid[e]) begin
            beats_reg[e] <= beats_reg[e] + 1'b1;
          end
        end
        if (all_beats) begin
          bank_state_reg[fill_bank_reg] <= BANK_FULL;
        end
      end
      if (drain_done) begin
        bank_state_reg[drain_bank_reg] <= BANK_FREE;
        drain_bank_reg <= ~drain_bank_reg;
      end
    end
  end

  always @* begin
    all_beats = 1'b1;
    for (e = 0; e < ENGINES; e = e + 1) begin
      if (beats_reg[e] != BEATS_PER_ENGINE) begin
        all_beats = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      status_reg <= trk_status;
      meta_index_reg[other_bank] <= epoch_index;
      meta_number_reg[other_bank] <= epoch_number;
      meta_dropped_reg[other_bank] <= dropped_count;
      meta_period_reg[other_bank] <= period;
    end
  end

  // the front-end fields are taken when the bank becomes full, at least two
  // cycles after latch_epoch, and dm_ifm holds them until the next epoch
  always @(posedge clk) begin
    if (!accept && !drop && filling && all_beats) begin
      front_flags_reg[fill_bank_reg] <= front_end_flags;
      front_words_reg[fill_bank_reg] <= front_end_words;
    end
  end

  // bank memories, one per engine
  genvar g;
  generate
    for (g = 0; g < ENGINES; g = g + 1) begin : g_engine
      wire [2:0] channel = latch_channel[5*g+:3];
      wire [127:0] engine_status = status_reg[128*g+:128];
      wire [ENTRY_W-1:0] entry = {
        engine_status[{channel, 4'd0}+:16], latch_data[256*g+:STATE_BITS]
      };
      wire write = latch_valid[g] && filling;
      wire read = (writer_reg == WRITER_READ) && !front_reg && (read_engine == g);

      dm_ram_sp #(
          .WIDTH     (ENTRY_W),
          .DEPTH     (8),
          .ADDR_WIDTH(3)
      ) u_bank0 (
          .clk  (clk),
          .en   ((write && !fill_bank_reg) || (read && !drain_bank_reg)),
          .we   (write && !fill_bank_reg),
          .addr (write && !fill_bank_reg ? channel : channel_reg[2:0]),
          .wdata(entry),
          .rdata(rdata_bank0[ENTRY_W*g+:ENTRY_W])
      );

      dm_ram_sp #(
          .WIDTH     (ENTRY_W),
          .DEPTH     (8),
          .ADDR_WIDTH(3)
      ) u_bank1 (
          .clk  (clk),
          .en   ((write && fill_bank_reg) || (read && drain_bank_reg)),
          .we   (write && fill_bank_reg),
          .addr (write && fill_bank_reg ? channel : channel_reg[2:0]),
          .wdata(entry),
          .rdata(rdata_bank1[ENTRY_W*g+:ENTRY_W])
      );
    end
  endgenerate

  // record writer
  always @(posedge clk) begin
    if (!rst_n) begin
      writer_reg <= WRITER_IDLE;
      channel_reg <= 5'd0;
      front_reg <= 1'b0;
      beat_reg <= 3'd0;
      m_rec_valid <= 1'b0;
      m_rec_last <= 1'b0;
    end else begin
      if (m_rec_valid && m_rec_ready) begin
        m_rec_valid <= 1'b0;
      end
      case (writer_reg)
        WRITER_IDLE: begin
          if (bank_state_reg[drain_bank_reg] == BANK_FULL) begin
            writer_reg  <= WRITER_READ;
            channel_reg <= 5'd0;
            front_reg   <= 1'b0;
          end
        end
        WRITER_READ: begin
          writer_reg <= WRITER_WAIT;
        end
        WRITER_WAIT: begin
          writer_reg <= WRITER_SEND;
          beat_reg   <= 3'd0;
        end
        WRITER_SEND: begin
          if (load_beat) begin
            m_rec_valid <= 1'b1;
            m_rec_last <= (beat_reg == 3'd7);
            beat_reg <= beat_reg + 1'b1;
            if (beat_reg == 3'd7) begin
              if (front_reg) begin
                writer_reg <= WRITER_FINISH;
              end else if (channel_reg != LAST_CHANNEL) begin
                writer_reg  <= WRITER_READ;
                channel_reg <= channel_reg + 1'b1;
              end else if (front_enable_reg[drain_bank_reg]) begin
                writer_reg <= WRITER_READ;
                front_reg  <= 1'b1;
              end else begin
                writer_reg <= WRITER_FINISH;
              end
            end
          end
        end
        WRITER_FINISH: begin
          if (drain_done) begin
            writer_reg <= WRITER_IDLE;
          end
        end
        default: begin
          writer_reg <= WRITER_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (writer_reg == WRITER_WAIT) begin
      entry_reg <= read_entry;
    end
    if (load_beat) begin
      m_rec_data <= front_reg ? front_word : word;
    end
  end

  // bank output of the engine being read
  always @* begin
    read_entry = {ENTRY_W{1'b0}};
    for (e = 0; e < ENGINES; e = e + 1) begin
      if (read_engine == e[1:0]) begin
        read_entry = read_entry | (drain_bank_reg ? rdata_bank1[ENTRY_W*e+:ENTRY_W] :
                                   rdata_bank0[ENTRY_W*e+:ENTRY_W]);
      end
    end
  end

  // measurement record
  always @* begin
    word = 64'd0;
    case (beat_reg)
      3'd0: begin
        word[3:0] = `DM_REC_MEAS;
        word[`DM_MEAS_FLAG_EPOCH_DROPPED] = drop_flag_reg;
        word[`DM_MEAS_FLAG_RUNNING] = entry_reg[192];
        word[`DM_MEAS_FLAG_GPS] = entry_reg[193];
        word[23:16] = {3'd0, channel_reg};
      end
      3'd1: word = meta_index_reg[drain_bank_reg];
      3'd2: word = entry_reg[63:0];
      3'd3: word = {entry_reg[191:176], entry_reg[111:64]};
      3'd4: word = entry_reg[175:112];
      3'd5: begin
        word = {
          entry_reg[ENTRY_W-1:STATE_BITS],
          meta_dropped_reg[drain_bank_reg],
          meta_number_reg[drain_bank_reg]
        };
      end
      3'd6: word[PERIOD_W-1:0] = meta_period_reg[drain_bank_reg];
      default: word = 64'd0;
    endcase
  end

  // front-end record
  always @* begin
    front_word = 64'd0;
    case (beat_reg)
      3'd0: begin
        front_word[3:0] = `DM_REC_FRONT_END;
        front_word[`DM_MEAS_FLAG_EPOCH_DROPPED] = drop_flag_reg;
        front_word[FLAG_FIRST+:5] = front_flags_reg[drain_bank_reg][4:0];
        front_word[SOURCE_FIRST+:2] = front_flags_reg[drain_bank_reg][6:5];
      end
      3'd1: front_word = meta_index_reg[drain_bank_reg];
      3'd2: front_word = front_words_reg[drain_bank_reg][0+:64];
      3'd3: front_word = front_words_reg[drain_bank_reg][64+:64];
      3'd4: front_word = front_words_reg[drain_bank_reg][128+:64];
      3'd5: front_word = front_words_reg[drain_bank_reg][192+:64];
      3'd6: front_word = front_words_reg[drain_bank_reg][256+:64];
      default: front_word = front_words_reg[drain_bank_reg][320+:64];
    endcase
  end

endmodule
