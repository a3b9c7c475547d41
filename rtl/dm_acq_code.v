module dm_acq_code #(
    parameter POINTS = 16384,
    parameter DELAY  = 0
) (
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
    output [15:0] out_re,
    output [15:0] out_turned_re,
    output [15:0] out_turned_im
);

  `include "dm_defs.vh"

  localparam LOG2_POINTS = $clog2(POINTS);
  localparam [LOG2_POINTS-1:0] LAST_SAMPLE = {LOG2_POINTS{1'b1}};
  localparam [7:0] FIRST_SHORT_SLOT = `DM_E1_SLOTS;
  localparam [13:0] SHORT_BASE = `DM_GPS_BASE_WORD - 32 * `DM_E1_SLOTS;

  // resampler interval recurrence, see dm_acq_resamp
  localparam [28:0] PHASE_SHORT = 29'd229217621;
  localparam [28:0] PHASE_LONG = 29'd83532354;

  // half chips advance 341 / 9375 per input sample
  localparam [13:0] STEP_13 = 14'd4433;
  localparam [13:0] STEP_14 = 14'd4774;
  localparam [13:0] CROSS_13 = 14'd4942;
  localparam [13:0] CROSS_14 = 14'd4601;
  localparam [13:0] CEIL_OFFSET = 14'd9716;
  localparam [11:0] CEIL_FACTOR = 12'd3075;

  // fetch both codes into the local buffers
  reg         short_reg;
  reg         two_reg;
  reg  [ 7:0] slot_a_reg;
  reg  [ 7:0] slot_b_reg;
  reg         loading_reg;
  reg         loaded_reg;
  reg         valid_reg;
  reg  [13:0] addr_reg;
  reg  [ 8:0] request_reg;
  reg  [ 8:0] response_reg;
  reg         prime_all_reg;
  reg         settling_reg;
  wire [ 1:0] priming;
  wire        frame_end;
  wire [ 8:0] words;
  wire [ 8:0] total;
  wire [ 8:0] next_request;
  wire        next_second;
  wire [ 6:0] next_word;
  wire [13:0] base_a;
  wire [13:0] base_b;
  wire        response_second;
  wire [ 6:0] response_word;

  function [13:0] code_base;
    input [7:0] slot;
    begin
      if (slot < FIRST_SHORT_SLOT) begin
        code_base = {slot[6:0], 7'd0};
      end else begin
        code_base = SHORT_BASE + {1'b0, slot, 5'd0};
      end
    end
  endfunction

  assign words           = short_reg ? 9'd32 : 9'd128;
  assign total           = two_reg ? {words[7:0], 1'b0} : words;
  assign next_request    = request_reg + 1'b1;
  assign next_second     = short_reg ? next_request[5] : next_request[7];
  assign next_word       = short_reg ? {2'd0, next_request[4:0]} : next_request[6:0];
  assign base_a          = code_base(slot_a_reg);
  assign base_b          = code_base(slot_b_reg);
  assign response_second = short_reg ? response_reg[5] : response_reg[7];
  assign response_word   = short_reg ? {2'd0, response_reg[4:0]} : response_reg[6:0];

  always @(posedge clk) begin
    if (load_start) begin
      short_reg  <= (slot_a >= FIRST_SHORT_SLOT);
      two_reg    <= two_codes;
      slot_a_reg <= slot_a;
      slot_b_reg <= slot_b;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      loading_reg   <= 1'b0;
      loaded_reg    <= 1'b0;
      valid_reg     <= 1'b0;
      request_reg   <= 9'd0;
      response_reg  <= 9'd0;
      prime_all_reg <= 1'b0;
      settling_reg  <= 1'b0;
    end else begin
      prime_all_reg <= 1'b0;
      if (load_start) begin
        loading_reg  <= 1'b1;
        loaded_reg   <= 1'b0;
        settling_reg <= 1'b0;
        valid_reg    <= 1'b0;
        request_reg  <= 9'd0;
        response_reg <= 9'd0;
      end else if (loading_reg) begin
        if (!valid_reg && request_reg == 9'd0 && response_reg == 9'd0) begin
          valid_reg <= 1'b1;
          addr_reg  <= base_a;
        end else if (valid_reg && m_code_ready) begin
          request_reg <= next_request;
          if (next_request == total) begin
            valid_reg <= 1'b0;
          end
          addr_reg <= (next_second ? base_b : base_a) + {7'd0, next_word};
        end
        if (m_code_rvalid) begin
          response_reg <= response_reg + 1'b1;
        end
        if (response_reg == total && !valid_reg) begin
          loading_reg   <= 1'b0;
          prime_all_reg <= 1'b1;
          settling_reg  <= 1'b1;
        end
      end else if (settling_reg && !prime_all_reg && (priming == 2'b00)) begin
        settling_reg <= 1'b0;
        loaded_reg   <= 1'b1;
      end
    end
  end

  // replica interval and half-chip recurrences, one output per cycle
  reg                    active_reg;
  reg  [LOG2_POINTS-1:0] count_reg;
  reg                    code_reg;
  reg                    bpsk_reg;
  reg  [           28:0] phase_reg;
  reg  [           13:0] rest_reg;
  reg                    half_reg;
  wire                   long_interval;
  wire                   crossing;
  wire                   advance;
  wire [            1:0] chip_now;
  wire [            1:0] chip_after;
  wire                   chip_a;
  wire                   chip_b;
  wire                   start;

  dm_acq_pulse_delay #(
      .LENGTH(DELAY)
  ) u_start_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (gen_start),
      .dout (start)
  );

  assign frame_end     = active_reg && (count_reg == LAST_SAMPLE);
  assign long_interval = (phase_reg < PHASE_SHORT);
  assign crossing      = (rest_reg >= (long_interval ? CROSS_14 : CROSS_13));
  assign advance       = active_reg && crossing && half_reg;
  assign chip_a        = code_reg ? chip_now[1] : chip_now[0];
  assign chip_b        = code_reg ? chip_after[1] : chip_after[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      count_reg  <= {LOG2_POINTS{1'b0}};
    end else if (start) begin
      active_reg <= 1'b1;
      count_reg  <= {LOG2_POINTS{1'b0}};
    end else if (active_reg) begin
      count_reg <= count_reg + 1'b1;
      if (count_reg == LAST_SAMPLE) begin
        active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      code_reg  <= gen_code;
      bpsk_reg  <= bpsk;
      phase_reg <= 29'd0;
      rest_reg  <= 14'd0;
      half_reg  <= 1'b0;
    end else if (active_reg) begin
      if (long_interval) begin
        phase_reg <= phase_reg + PHASE_LONG;
        rest_reg  <= crossing ? rest_reg - CROSS_14 : rest_reg + STEP_14;
      end else begin
        phase_reg <= phase_reg - PHASE_SHORT;
        rest_reg  <= crossing ? rest_reg - CROSS_13 : rest_reg + STEP_13;
      end
      half_reg <= half_reg ^ crossing;
    end
  end

  // value of the interval: n_a inputs on this half chip, the rest on the next
  reg            pipe_valid_reg[1:6];
  reg            pipe_long_reg [1:3];
  reg            pipe_cross_reg[1:3];
  reg            sign_a_reg    [1:3];
  reg            sign_b_reg    [1:3];
  reg     [13:0] pipe_rest_reg;
  reg     [13:0] distance_reg;
  reg     [25:0] product_reg;
  reg     [ 5:0] value_reg;
  reg     [15:0] out_re_reg;
  reg     [15:0] late_re_reg   [1:2];
  reg     [ 9:0] angle_reg;
  reg            out_valid_reg;
  wire    [ 4:0] samples;
  wire    [ 4:0] first_part;
  wire    [ 4:0] second_part;
  wire    [ 5:0] term_a;
  wire    [ 5:0] term_b;
  integer        i;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 1; i <= 6; i = i + 1) pipe_valid_reg[i] <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      pipe_valid_reg[1] <= active_reg;
      for (i = 2; i <= 6; i = i + 1) pipe_valid_reg[i] <= pipe_valid_reg[i-1];
      out_valid_reg <= pipe_valid_reg[6];
    end
  end

  always @(posedge clk) begin
    pipe_long_reg[1]  <= long_interval;
    pipe_cross_reg[1] <= crossing;
    sign_a_reg[1]     <= chip_a ^ (!bpsk_reg && half_reg);
    sign_b_reg[1]     <= half_reg ? chip_b : (chip_a ^ !bpsk_reg);
    pipe_rest_reg     <= rest_reg;
    for (i = 2; i <= 3; i = i + 1) begin
      pipe_long_reg[i]  <= pipe_long_reg[i-1];
      pipe_cross_reg[i] <= pipe_cross_reg[i-1];
      sign_a_reg[i]     <= sign_a_reg[i-1];
      sign_b_reg[i]     <= sign_b_reg[i-1];
    end
    distance_reg   <= CEIL_OFFSET - pipe_rest_reg;
    product_reg    <= distance_reg * CEIL_FACTOR;
    value_reg      <= term_a + term_b;
    out_re_reg     <= {{2{value_reg[5]}}, value_reg, 8'd0};
    late_re_reg[1] <= out_re_reg;
    late_re_reg[2] <= late_re_reg[1];
    angle_reg      <= {1'b0, count_reg[LOG2_POINTS-1:LOG2_POINTS-9]};
  end

  // lane 1 replica, turned by half a bin over the dwell: the angle of
  // sample n is taken one cycle after its count and meets r(n) three cycles
  // later
  dm_acq_rotate #(
      .DATA_DELAY(0),
      .SHIFT     (3)
  ) u_rotate (
      .clk   (clk),
      .angle (angle_reg),
      .x     (value_reg),
      .y     (6'd0),
      .out_re(out_turned_re),
      .out_im(out_turned_im)
  );

  wire unused_product = ^{product_reg[25], product_reg[19:0]};

  assign samples     = pipe_long_reg[3] ? 5'd14 : 5'd13;
  assign first_part  = pipe_cross_reg[3] ? product_reg[24:20] : samples;
  assign second_part = samples - first_part;
  assign term_a      = sign_a_reg[3] ? -{1'b0, first_part} : {1'b0, first_part};
  assign term_b      = sign_b_reg[3] ? -{1'b0, second_part} : {1'b0, second_part};

  // one buffer and chip stream per code
  genvar stream;
  generate
    for (stream = 0; stream < 2; stream = stream + 1) begin : g_stream
      reg         fill_we;
      reg  [ 6:0] ram_addr;
      reg         ram_read;
      wire [31:0] ram_rdata;
      reg  [31:0] word_reg;
      reg  [31:0] next_word_reg;
      reg  [ 4:0] bit_reg;
      reg  [11:0] chip_index_reg;
      reg  [ 6:0] word_index_reg;
      reg  [ 1:0] fetch_reg;
      reg         priming_reg;
      reg  [ 1:0] prime_step_reg;
      reg         chip_cur_reg;
      reg         chip_next_reg;
      wire        mine;
      wire        prime_go;
      wire        step_chip;
      wire        word_end;
      wire        code_end;
      wire [ 6:0] last_word;
      wire [11:0] last_chip;
      wire [ 6:0] new_word;

      assign mine      = (code_reg == stream);
      assign step_chip = advance && mine;
      assign prime_go  = prime_all_reg || (frame_end && mine);
      assign last_word = short_reg ? 7'd31 : 7'd127;
      assign last_chip = short_reg ? 12'd1022 : 12'd4091;
      assign code_end  = (chip_index_reg == last_chip);
      assign word_end  = (bit_reg == 5'd31) || code_end;
      assign new_word  = code_end ? 7'd0 : word_index_reg + 1'b1;

      always @(*) begin
        fill_we  = loading_reg && m_code_rvalid && (response_second == stream);
        ram_read = 1'b0;
        ram_addr = response_word;
        if (!fill_we) begin
          if (priming_reg && !prime_step_reg[1]) begin
            ram_read = 1'b1;
            ram_addr = {6'd0, prime_step_reg[0]};
          end else if (fetch_reg == 2'd1) begin
            ram_read = 1'b1;
            ram_addr = (word_index_reg == last_word) ? 7'd0 : word_index_reg + 1'b1;
          end
        end
      end

      dm_ram_sp #(
          .WIDTH     (32),
          .DEPTH     (128),
          .ADDR_WIDTH(7)
      ) u_buffer (
          .clk  (clk),
          .en   (fill_we || ram_read),
          .we   (fill_we),
          .addr (ram_addr),
          .wdata(m_code_rdata),
          .rdata(ram_rdata)
      );

      // prime from the code's first two words after a load and after each
      // frame, so that every frame starts at chip 0
      always @(posedge clk) begin
        if (!rst_n) begin
          priming_reg    <= 1'b0;
          prime_step_reg <= 2'd0;
        end else if (prime_go) begin
          priming_reg    <= 1'b1;
          prime_step_reg <= 2'd0;
        end else if (priming_reg) begin
          prime_step_reg <= prime_step_reg + 1'b1;
          if (prime_step_reg == 2'd3) begin
            priming_reg <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          fetch_reg <= 2'd0;
        end else if (loading_reg || prime_go || priming_reg) begin
          fetch_reg <= 2'd0;
        end else if (step_chip && word_end) begin
          fetch_reg <= 2'd1;
        end else if (fetch_reg != 2'd0) begin
          fetch_reg <= fetch_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (priming_reg) begin
          case (prime_step_reg)
            2'd1:    word_reg <= ram_rdata;
            2'd2:    next_word_reg <= ram_rdata;
            2'd3: begin
              chip_cur_reg   <= word_reg[0];
              chip_next_reg  <= word_reg[1];
              bit_reg        <= 5'd2;
              chip_index_reg <= 12'd2;
              word_index_reg <= 7'd0;
            end
            default: ;
          endcase
        end else begin
          if (fetch_reg == 2'd2) begin
            next_word_reg <= ram_rdata;
          end
          if (step_chip) begin
            chip_cur_reg   <= chip_next_reg;
            chip_next_reg  <= word_reg[bit_reg];
            chip_index_reg <= code_end ? 12'd0 : chip_index_reg + 1'b1;
            if (word_end) begin
              word_reg       <= next_word_reg;
              bit_reg        <= 5'd0;
              word_index_reg <= new_word;
            end else begin
              bit_reg <= bit_reg + 1'b1;
            end
          end
        end
      end

      assign priming[stream]    = priming_reg;
      assign chip_now[stream]   = chip_cur_reg;
      assign chip_after[stream] = chip_next_reg;
    end
  endgenerate

  assign loaded       = loaded_reg;
  assign m_code_valid = valid_reg;
  assign m_code_addr  = addr_reg;
  assign out_valid    = out_valid_reg;
  assign out_re       = late_re_reg[2];

endmodule
