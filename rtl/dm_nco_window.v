module dm_nco_window (
    input clk,
    input rst_n,

    input        phase_valid,
    input [ 2:0] phase_channel,
    input [11:0] phase_chip,
    input        phase_half,
    input        phase_long,
    input        phase_swap,

    input [ 2:0] target_channel,
    input        target_valid,
    input [11:0] target_base,
    input [ 7:0] target_pilot_slot,
    input [ 7:0] target_data_slot,
    input        target_long,

    input [63:0] pilot_slots,
    input [63:0] data_slots,

    output [47:0] window_value,

    output        m_code_valid,
    input         m_code_ready,
    output [13:0] m_code_addr,
    input         m_code_rvalid,
    input  [31:0] m_code_rdata
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8;
  localparam MAIN_ENTRIES = 48;
  localparam SWAP_ENTRIES = 80;
  localparam FIFO_DEPTH = 32;
  localparam FIFO_AW = 5;
  localparam MAIN_LIMIT = 30;
  localparam SWAP_LIMIT = 16;
  localparam [13:0] GPS_BASE_OFFSET = 14'd9600;

  function [1:0] mod3;
    input [11:0] value;
    reg [4:0] digits;
    reg [2:0] folded;
    begin
      digits = {3'd0, value[1:0]} + {3'd0, value[3:2]} + {3'd0, value[5:4]} +
          {3'd0, value[7:6]} + {3'd0, value[9:8]} + {3'd0, value[11:10]};
      folded = {1'b0, digits[1:0]} + {1'b0, digits[3:2]} + {2'd0, digits[4]};
      case (folded)
        3'd0, 3'd3, 3'd6: mod3 = 2'd0;
        3'd1, 3'd4, 3'd7: mod3 = 2'd1;
        default: mod3 = 2'd2;
      endcase
    end
  endfunction

  function [1:0] sub3;
    input [1:0] a;
    input [1:0] b;
    reg [2:0] d;
    begin
      d = {1'b0, a} + 3'd3 - {1'b0, b};
      sub3 = (d >= 3'd3) ? d[1:0] - 2'd3 : d[1:0];
    end
  endfunction

  function [13:0] slot_base;
    input [7:0] slot_number;
    begin
      if (slot_number < `DM_E1_SLOTS) slot_base = {slot_number[6:0], 7'd0};
      else slot_base = GPS_BASE_OFFSET + {1'b0, slot_number, 5'd0};
    end
  endfunction

  // window entries, index 6 ch + 3 code + chip mod 3
  reg [11:0] tag_reg[0:MAIN_ENTRIES-1];
  reg [MAIN_ENTRIES-1:0] assigned_reg;
  reg [MAIN_ENTRIES-1:0] value_reg;
  reg [MAIN_ENTRIES-1:0] filled_reg;
  reg [MAIN_ENTRIES-1:0] busy_reg;
  reg [MAIN_ENTRIES-1:0] dirty_reg;

  // swap sets, index 10 ch + 5 code + offset
  reg [SWAP_ENTRIES-1:0] swap_value_reg;
  reg [SWAP_ENTRIES-1:0] swap_filled_reg;
  reg [SWAP_ENTRIES-1:0] swap_busy_reg;
  reg [SWAP_ENTRIES-1:0] swap_dirty_reg;

  reg [CHANNELS-1:0] target_valid_reg;
  reg [11:0] target_base_reg[0:CHANNELS-1];
  reg [7:0] target_pilot_reg[0:CHANNELS-1];
  reg [7:0] target_data_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] target_long_reg;

  // wanted chips
  wire [11:0] length = phase_long ? `DM_GPS_CHIPS : `DM_E1_CHIPS;
  wire [11:0] chip_before = (phase_chip == 12'd0) ? length - 12'd1 : phase_chip - 12'd1;
  wire [11:0] first_chip = phase_half ? phase_chip : chip_before;
  wire [11:0] second_chip = (first_chip == length - 12'd1) ? 12'd0 : first_chip + 12'd1;
  wire [11:0] third_chip = (second_chip == length - 12'd1) ? 12'd0 : second_chip + 12'd1;
  wire [12:0] offset_raw = {1'b0, first_chip} - {1'b0, target_base_reg[phase_channel]};
  wire [12:0] offset_wrapped = offset_raw[12] ? offset_raw + {1'b0, length} : offset_raw;

  reg update_valid_reg;
  reg [2:0] update_channel_reg;
  reg update_swap_reg;
  reg [11:0] update_chip_reg[0:2];
  reg [1:0] update_index_reg;
  reg [2:0] update_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      update_valid_reg <= 1'b0;
    end else begin
      update_valid_reg <= phase_valid;
    end
  end

  always @(posedge clk) begin
    update_channel_reg <= phase_channel;
    update_swap_reg <= phase_swap;
    update_chip_reg[0] <= first_chip;
    update_chip_reg[1] <= second_chip;
    update_chip_reg[2] <= third_chip;
    update_index_reg <= mod3(first_chip);
    update_offset_reg <= (offset_wrapped > 13'd2) ? 3'd2 : offset_wrapped[2:0];
  end

  // swap-set retarget
  wire target_change = (target_valid != target_valid_reg[target_channel]) ||
      (target_valid && ((target_base != target_base_reg[target_channel]) ||
      (target_pilot_slot != target_pilot_reg[target_channel]) ||
      (target_data_slot != target_data_reg[target_channel]) ||
      (target_long != target_long_reg[target_channel])));

  always @(posedge clk) begin
    if (!rst_n) begin
      target_valid_reg <= {CHANNELS{1'b0}};
    end else if (target_change) begin
      target_valid_reg[target_channel] <= target_valid;
    end
  end

  // A target that goes invalid keeps its last slots and base, because a swap-set fetch
  // already selected for it still forms its address from them (its response is discarded).
  always @(posedge clk) begin
    if (target_change && target_valid) begin
      target_base_reg[target_channel]  <= target_base;
      target_pilot_reg[target_channel] <= target_pilot_slot;
      target_data_reg[target_channel]  <= target_data_slot;
      target_long_reg[target_channel]  <= target_long;
    end
  end

  // fetch selection
  reg select_valid_reg;
  reg select_swap_reg;
  reg request_valid_reg;
  reg [13:0] request_addr_reg;
  reg [12:0] request_id_reg;
  reg [FIFO_AW:0] fifo_count_reg;

  wire request_accept = request_valid_reg && m_code_ready;
  wire select_move = select_valid_reg && (!request_valid_reg || m_code_ready);
  wire select_open = !select_valid_reg || select_move;
  wire [FIFO_AW+1:0] outstanding = {1'b0, fifo_count_reg} + {{FIFO_AW{1'b0}}, request_valid_reg} +
      {{FIFO_AW{1'b0}}, select_valid_reg};

  reg [MAIN_ENTRIES-1:0] main_eligible;
  reg [SWAP_ENTRIES-1:0] swap_eligible;
  reg main_found;
  reg swap_found;
  reg [6:0] main_pick;
  reg [6:0] swap_pick;
  reg [2:0] main_pick_channel;
  reg [2:0] swap_pick_channel;
  reg main_pick_code;
  reg swap_pick_code;
  reg [2:0] main_pick_offset;
  reg [11:0] main_pick_tag;
  reg [2:0] swap_pick_offset;
  integer i;
  integer j;

  always @(*) begin
    for (i = 0; i < MAIN_ENTRIES; i = i + 1) begin
      main_eligible[i] = assigned_reg[i] && !filled_reg[i] && !busy_reg[i];
    end
    for (j = 0; j < SWAP_ENTRIES; j = j + 1) begin
      swap_eligible[j] = target_valid_reg[j/10] && !swap_filled_reg[j] && !swap_busy_reg[j];
    end
  end

  integer channel;
  integer code;
  integer offset;

  // lowest entry first
  always @(*) begin
    main_found = 1'b0;
    main_pick = 7'd0;
    main_pick_channel = 3'd0;
    main_pick_code = 1'b0;
    main_pick_offset = 3'd0;
    main_pick_tag = 12'd0;
    swap_found = 1'b0;
    swap_pick = 7'd0;
    swap_pick_channel = 3'd0;
    swap_pick_code = 1'b0;
    swap_pick_offset = 3'd0;
    for (channel = CHANNELS - 1; channel >= 0; channel = channel - 1) begin
      for (code = 1; code >= 0; code = code - 1) begin
        for (offset = 2; offset >= 0; offset = offset - 1) begin
          if (main_eligible[channel*6+code*3+offset]) begin
            main_found = 1'b1;
            main_pick = channel[6:0] * 7'd6 + code[6:0] * 7'd3 + offset[6:0];
            main_pick_channel = channel[2:0];
            main_pick_code = code[0];
            main_pick_offset = offset[2:0];
            main_pick_tag = tag_reg[channel*6+code*3+offset];
          end
        end
        for (offset = 4; offset >= 0; offset = offset - 1) begin
          if (swap_eligible[channel*10+code*5+offset]) begin
            swap_found = 1'b1;
            swap_pick = channel[6:0] * 7'd10 + code[6:0] * 7'd5 + offset[6:0];
            swap_pick_channel = channel[2:0];
            swap_pick_code = code[0];
            swap_pick_offset = offset[2:0];
          end
        end
      end
    end
  end

  wire select_main = select_open && main_found && (outstanding < MAIN_LIMIT);
  wire select_swap = select_open && !select_main && swap_found && (outstanding < SWAP_LIMIT);
  wire select_now = select_main || select_swap;

  reg [2:0] select_channel_reg;
  reg select_code_reg;
  reg [2:0] select_offset_reg;
  reg [11:0] select_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_valid_reg <= 1'b0;
    end else if (select_open) begin
      select_valid_reg <= select_now;
    end
  end

  always @(posedge clk) begin
    if (select_open) begin
      select_swap_reg <= select_swap;
      select_channel_reg <= select_swap ? swap_pick_channel : main_pick_channel;
      select_code_reg <= select_swap ? swap_pick_code : main_pick_code;
      select_offset_reg <= select_swap ? swap_pick_offset : main_pick_offset;
      select_tag_reg <= main_pick_tag;
    end
  end

  // request address
  wire [11:0] swap_length = target_long_reg[select_channel_reg] ? `DM_GPS_CHIPS : `DM_E1_CHIPS;
  wire [12:0] swap_sum = {1'b0, target_base_reg[select_channel_reg]} + {10'd0, select_offset_reg};
  wire [11:0] swap_chip = (swap_sum >= {1'b0, swap_length}) ? swap_sum[11:0] - swap_length :
      swap_sum[11:0];
  wire [11:0] select_chip = select_swap_reg ? swap_chip : select_tag_reg;
  wire [7:0] main_slot = select_code_reg ? data_slots[select_channel_reg*8+:8] :
      pilot_slots[select_channel_reg*8+:8];
  wire [7:0] swap_slot = select_code_reg ? target_data_reg[select_channel_reg] :
      target_pilot_reg[select_channel_reg];
  wire [7:0] select_slot = select_swap_reg ? swap_slot : main_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
    end else if (select_move) begin
      request_valid_reg <= 1'b1;
    end else if (request_accept) begin
      request_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (select_move) begin
      request_addr_reg <= slot_base(select_slot) + {7'd0, select_chip[11:5]};
      request_id_reg <= {
        select_swap_reg, select_channel_reg, select_code_reg, select_offset_reg, select_chip[4:0]
      };
    end
  end

  assign m_code_valid = request_valid_reg;
  assign m_code_addr  = request_addr_reg;

  // outstanding fetches
  reg [12:0] fifo_reg[0:FIFO_DEPTH-1];
  reg [FIFO_AW-1:0] fifo_write_reg;
  reg [FIFO_AW-1:0] fifo_read_reg;

  wire response = m_code_rvalid && (fifo_count_reg != 0);
  wire [12:0] head = fifo_reg[fifo_read_reg];
  wire head_swap = head[12];
  wire [2:0] head_channel = head[11:9];
  wire head_code = head[8];
  wire [2:0] head_offset = head[7:5];
  wire head_bit = m_code_rdata[head[4:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_write_reg <= {FIFO_AW{1'b0}};
      fifo_read_reg  <= {FIFO_AW{1'b0}};
      fifo_count_reg <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      if (request_accept) begin
        fifo_write_reg <= fifo_write_reg + 1'b1;
      end
      if (response) begin
        fifo_read_reg <= fifo_read_reg + 1'b1;
      end
      fifo_count_reg <= fifo_count_reg + {{FIFO_AW{1'b0}}, request_accept} -
          {{FIFO_AW{1'b0}}, response};
    end
  end

  always @(posedge clk) begin
    if (request_accept) begin
      fifo_reg[fifo_write_reg] <= request_id_reg;
    end
  end

  // entry updates
  genvar g;
  generate
    for (g = 0; g < MAIN_ENTRIES; g = g + 1) begin : g_main
      localparam integer CHANNEL = g / 6;
      localparam integer CODE = (g / 3) % 2;
      localparam integer OFFSET = g % 3;
      localparam integer SWAP_FIRST = CHANNEL * 10 + CODE * 5;

      wire hit_update = update_valid_reg && (update_channel_reg == CHANNEL[2:0]);
      wire hit_select = select_open && select_main && (main_pick == g[6:0]);
      wire hit_response = response && !head_swap && (head_channel == CHANNEL[2:0]) &&
          (head_code == CODE[0]) && (head_offset == OFFSET[2:0]);
      wire [1:0] rank = sub3(OFFSET[1:0], update_index_reg);
      wire [11:0] wanted = (rank == 2'd0) ? update_chip_reg[0] :
          (rank == 2'd1) ? update_chip_reg[1] : update_chip_reg[2];
      wire [2:0] source = update_offset_reg + {1'b0, rank};
      wire [4:0] swap_filled_set = swap_filled_reg[SWAP_FIRST+:5];
      wire [4:0] swap_value_set = swap_value_reg[SWAP_FIRST+:5];
      wire source_filled = (source > 3'd4) ? 1'b0 : swap_filled_set[source];
      wire source_value = (source > 3'd4) ? 1'b0 : swap_value_set[source];
      wire retag = hit_update && (update_swap_reg || !assigned_reg[g] || (tag_reg[g] != wanted));
      wire still_busy = busy_reg[g] && !hit_response;
      wire accept = hit_response && !dirty_reg[g];

      always @(posedge clk) begin
        if (!rst_n) begin
          assigned_reg[g] <= 1'b0;
          filled_reg[g] <= 1'b0;
          busy_reg[g] <= 1'b0;
          dirty_reg[g] <= 1'b0;
        end else begin
          assigned_reg[g] <= assigned_reg[g] || retag;
          busy_reg[g] <= still_busy || hit_select;
          if (retag) begin
            dirty_reg[g]  <= still_busy || hit_select;
            filled_reg[g] <= update_swap_reg && source_filled;
          end else if (hit_response) begin
            dirty_reg[g] <= 1'b0;
            if (accept) begin
              filled_reg[g] <= 1'b1;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (retag) begin
          tag_reg[g] <= wanted;
        end
        if (retag && update_swap_reg) begin
          value_reg[g] <= source_value;
        end else if (!retag && accept) begin
          value_reg[g] <= head_bit;
        end
      end

    end

    for (g = 0; g < SWAP_ENTRIES; g = g + 1) begin : g_swap
      localparam integer CHANNEL = g / 10;
      localparam integer CODE = (g / 5) % 2;
      localparam integer OFFSET = g % 5;

      wire retarget = target_change && (target_channel == CHANNEL[2:0]);
      wire hit_select = select_open && select_swap && (swap_pick == g[6:0]);
      wire hit_response = response && head_swap && (head_channel == CHANNEL[2:0]) &&
          (head_code == CODE[0]) && (head_offset == OFFSET[2:0]);
      wire still_busy = swap_busy_reg[g] && !hit_response;
      wire accept = hit_response && !swap_dirty_reg[g];

      always @(posedge clk) begin
        if (!rst_n) begin
          swap_filled_reg[g] <= 1'b0;
          swap_busy_reg[g]   <= 1'b0;
          swap_dirty_reg[g]  <= 1'b0;
        end else begin
          swap_busy_reg[g] <= still_busy || hit_select;
          if (retarget) begin
            swap_dirty_reg[g]  <= still_busy || hit_select;
            swap_filled_reg[g] <= 1'b0;
          end else if (hit_response) begin
            swap_dirty_reg[g] <= 1'b0;
            if (accept) begin
              swap_filled_reg[g] <= 1'b1;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (!retarget && accept) begin
          swap_value_reg[g] <= head_bit;
        end
      end
    end
  endgenerate

  assign window_value = value_reg;

endmodule
