`include "dm_defs.vh"

module dm_nco_run #(
    parameter ENGINE = 0
) (
    input clk,
    input rst_n,

    input       accept_valid,
    input       accept_start,
    input [2:0] accept_channel,

    input       commit,
    input [7:0] batch_start,

    input       decide_valid,
    input [2:0] decide_channel,
    input       decide_start_go,

    input  [ 7:0] run_state,
    input  [ 7:0] start_state,
    input  [79:0] slot_tags,
    output        tag_live,

    output reg                   run_valid,
    output reg [            4:0] run_channel,
    output reg [  `DM_RUN_W-1:0] run_tag,
    output     [8*`DM_RUN_W-1:0] run_tags
);

  localparam CHANNELS = 8;
  localparam TAG_W = `DM_RUN_W;
  localparam [1:0] ENGINE_ID = ENGINE;
  localparam SLOT_W = 5;
  localparam LINGER_W = 6;
  localparam [LINGER_W-1:0] LINGER_CYCLES = 6'd32;

  // issue counts, the tag of each pending START and the tag of each run
  reg  [TAG_W-1:0] issue_reg [0:CHANNELS-1];
  reg  [TAG_W-1:0] staged_reg[0:CHANNELS-1];
  reg  [TAG_W-1:0] start_reg [0:CHANNELS-1];
  reg  [TAG_W-1:0] tag_reg   [0:CHANNELS-1];

  // cycles since the run of each channel was last seen running
  reg  [LINGER_W-1:0] linger_reg[0:CHANNELS-1];

  wire [TAG_W-1:0] accept_tag = issue_reg[accept_channel] + 1'b1;
  wire [CHANNELS-1:0] live;

  assign tag_live = live[accept_channel];

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_channel
      wire hit = accept_valid && accept_channel == g[2:0];
      wire hit_start = hit && accept_start;
      wire [TAG_W-1:0] batch_tag = hit_start ? accept_tag : staged_reg[g];

      // live tags: the run until its last dump is in a dm_trk entry, a held
      // START, and the dumps waiting in dm_trk
      wire [TAG_W-1:0] next_tag = issue_reg[g] + 1'b1;
      wire [SLOT_W-1:0] entry0 = slot_tags[g*2*SLOT_W+:SLOT_W];
      wire [SLOT_W-1:0] entry1 = slot_tags[g*2*SLOT_W+SLOT_W+:SLOT_W];
      wire run_live = run_state[g] || (linger_reg[g] != {LINGER_W{1'b0}});

      assign live[g] = (run_live && tag_reg[g] == next_tag) ||
                       (start_state[g] && start_reg[g] == next_tag) ||
                       (entry0[SLOT_W-1] && entry0[TAG_W-1:0] == next_tag) ||
                       (entry1[SLOT_W-1] && entry1[TAG_W-1:0] == next_tag);

      always @(posedge clk) begin
        if (!rst_n) begin
          linger_reg[g] <= {LINGER_W{1'b0}};
        end else if (run_state[g]) begin
          linger_reg[g] <= LINGER_CYCLES;
        end else if (linger_reg[g] != {LINGER_W{1'b0}}) begin
          linger_reg[g] <= linger_reg[g] - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          issue_reg[g]  <= {TAG_W{1'b0}};
          staged_reg[g] <= {TAG_W{1'b0}};
          start_reg[g]  <= {TAG_W{1'b0}};
          tag_reg[g]    <= {TAG_W{1'b0}};
        end else begin
          if (hit) begin
            issue_reg[g] <= accept_tag;
          end
          if (hit_start) begin
            staged_reg[g] <= accept_tag;
          end
          if (commit && batch_start[g]) begin
            start_reg[g] <= batch_tag;
          end
          if (decide_valid && decide_channel == g[2:0] && decide_start_go) begin
            tag_reg[g] <= start_reg[g];
          end
        end
      end

      assign run_tags[g*TAG_W+:TAG_W] = tag_reg[g];
    end
  endgenerate

  // accepted START or STOP, to the loop processor
  always @(posedge clk) begin
    if (!rst_n) begin
      run_valid <= 1'b0;
    end else begin
      run_valid <= accept_valid;
    end
  end

  always @(posedge clk) begin
    run_channel <= {ENGINE_ID, accept_channel};
    run_tag <= accept_tag;
  end

endmodule
