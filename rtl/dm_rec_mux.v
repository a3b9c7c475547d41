module dm_rec_mux #(
    parameter SOURCES = 2
) (
    input clk,
    input rst_n,

    input  [   SOURCES-1:0] s_valid,
    output [   SOURCES-1:0] s_ready,
    input  [64*SOURCES-1:0] s_data,
    input  [   SOURCES-1:0] s_last,

    output        m_valid,
    input         m_ready,
    output [63:0] m_data,
    output        m_last
);

  function integer index_width;
    input integer count;
    integer value;
    begin
      index_width = 1;
      for (value = 2; value < count; value = value * 2) begin
        index_width = index_width + 1;
      end
    end
  endfunction

  localparam SOURCE_W = index_width(SOURCES);
  localparam SLOTS = 1 << SOURCE_W;
  localparam BEAT_W = 65;
  localparam BUFFER = 2;
  localparam COUNT_W = 2;
  localparam [COUNT_W-1:0] BUFFER_FULL = BUFFER;
  localparam [SOURCES-1:0] SOURCE_FIRST = 1;

  reg     [SOURCE_W-1:0] grant_reg;
  reg                    in_record_reg;
  reg     [SOURCE_W-1:0] pick;
  reg                    pick_found;
  integer                step;
  integer                candidate;

  // the streams padded to a power of two, so that every index is in range
  wire    [   SLOTS-1:0] slot_valid;
  wire    [   SLOTS-1:0] slot_last;
  wire    [        63:0] slot_data     [0:SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      if (slot < SOURCES) begin : g_source
        assign slot_valid[slot] = s_valid[slot];
        assign slot_last[slot]  = s_last[slot];
        assign slot_data[slot]  = s_data[64*slot+:64];
      end else begin : g_empty
        assign slot_valid[slot] = 1'b0;
        assign slot_last[slot]  = 1'b0;
        assign slot_data[slot]  = 64'd0;
      end
    end
  endgenerate

  wire [COUNT_W-1:0] buffer_count;
  wire               buffer_room = buffer_count != BUFFER_FULL;

  // next record, round-robin after the last granted source
  always @* begin
    pick       = grant_reg;
    pick_found = 1'b0;
    for (step = 1; step <= SOURCES; step = step + 1) begin
      candidate = {{(32 - SOURCE_W) {1'b0}}, grant_reg} + step;
      if (candidate >= SOURCES) begin
        candidate = candidate - SOURCES;
      end
      if (!pick_found && slot_valid[candidate[SOURCE_W-1:0]]) begin
        pick       = candidate[SOURCE_W-1:0];
        pick_found = 1'b1;
      end
    end
  end

  // a grant is held from the first beat of a record to its last
  wire [SOURCE_W-1:0] grant = in_record_reg ? grant_reg : pick;
  wire                grant_valid = in_record_reg | pick_found;
  wire                open = rst_n & grant_valid & buffer_room;
  wire                take = open & slot_valid[grant];
  wire                take_last = slot_last[grant];
  wire [        63:0] take_data = slot_data[grant];

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg     <= {SOURCE_W{1'b0}};
      in_record_reg <= 1'b0;
    end else if (take) begin
      grant_reg     <= grant;
      in_record_reg <= ~take_last;
    end
  end

  assign s_ready = open ? (SOURCE_FIRST << grant) : {SOURCES{1'b0}};

  // two-beat output buffer, so the ready signals do not depend on m_ready
  wire [BEAT_W-1:0] head;
  wire              head_valid;

  dm_dma_fifo #(
      .WIDTH  (BEAT_W),
      .DEPTH  (BUFFER),
      .COUNT_W(COUNT_W)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (take),
      .push_data ({take_last, take_data}),
      .pop       (m_valid & m_ready),
      .head_valid(head_valid),
      .head_data (head),
      .count     (buffer_count)
  );

  // the count clears at the first edge of reset, so the valid is also gated
  // to keep it low in the first cycle of a reset
  assign m_valid = head_valid & rst_n;
  assign m_data  = head[63:0];
  assign m_last  = head[64];

endmodule
