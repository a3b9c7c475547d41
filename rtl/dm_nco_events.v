module dm_nco_events #(
    parameter ENGINE = 0
) (
    input clk,
    input rst_n,

    input        refused,
    input        run_refused,
    input [ 2:0] arrive_channel,
    input [63:0] cmd_index,

    input        late_valid,
    input [ 2:0] late_channel,
    input [63:0] late_index,

    output reg        start_late_valid,
    output reg [ 4:0] start_late_channel,
    output reg        ev_valid,
    output reg [ 4:0] ev_channel,
    output reg [ 7:0] ev_code,
    output reg [63:0] ev_index
);

  `include "dm_defs.vh"

  localparam [1:0] ENGINE_ID = ENGINE;
  localparam EVENT_DEPTH = 8;

  // refused starts
  always @(posedge clk) begin
    if (!rst_n) begin
      start_late_valid <= 1'b0;
    end else begin
      start_late_valid <= refused;
    end
  end

  always @(posedge clk) begin
    start_late_channel <= {ENGINE_ID, arrive_channel};
  end

  // event queue
  reg [74:0] event_reg[0:EVENT_DEPTH-1];
  reg [2:0] event_write_reg;
  reg [2:0] event_read_reg;
  reg [3:0] event_count_reg;
  reg refused_reg;
  reg [7:0] refused_code_reg;
  reg [2:0] refused_channel_reg;
  reg [63:0] refused_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      refused_reg <= 1'b0;
    end else begin
      refused_reg <= refused || run_refused;
    end
  end

  always @(posedge clk) begin
    refused_channel_reg <= arrive_channel;
    refused_code_reg <= run_refused ? `DM_EVT_RUN_REFUSED : `DM_EVT_START_LATE;
    refused_index_reg <= cmd_index;
  end

  wire [3:0] event_room = EVENT_DEPTH[3:0] - event_count_reg;
  wire push_start = refused_reg && (event_room != 4'd0);
  wire push_update = late_valid && (event_room > {3'd0, push_start});
  wire pop_event = event_count_reg != 4'd0;
  wire [74:0] start_event = {refused_channel_reg, refused_code_reg, refused_index_reg};
  wire [74:0] update_event = {late_channel, `DM_EVT_UPDATE_LATE, late_index};

  always @(posedge clk) begin
    if (!rst_n) begin
      event_write_reg <= 3'd0;
      event_read_reg <= 3'd0;
      event_count_reg <= 4'd0;
      ev_valid <= 1'b0;
    end else begin
      event_write_reg <= event_write_reg + {2'd0, push_start} + {2'd0, push_update};
      event_read_reg <= event_read_reg + {2'd0, pop_event};
      event_count_reg <= event_count_reg + {3'd0, push_start} + {3'd0, push_update} -
          {3'd0, pop_event};
      ev_valid <= pop_event;
    end
  end

  always @(posedge clk) begin
    if (push_start) begin
      event_reg[event_write_reg] <= start_event;
    end
    if (push_update) begin
      event_reg[event_write_reg+{2'd0, push_start}] <= update_event;
    end
    ev_channel <= {ENGINE_ID, event_reg[event_read_reg][74:72]};
    ev_code <= event_reg[event_read_reg][71:64];
    ev_index <= event_reg[event_read_reg][63:0];
  end
endmodule
