module dm_sync_corr (
    input             clk,
    input             rst_n,
    input             in_valid,
    input      [24:0] in_hist,
    input      [24:0] in_code,
    input      [ 2:0] in_max_errors,
    input             in_step_off,
    input      [ 4:0] in_phase,
    input      [ 4:0] in_epoch,
    input             in_pol,
    output reg        unique_reg,
    output reg        found_half_reg,
    output reg        found_pol_reg,
    output reg [ 4:0] found_d_reg,
    output reg [ 4:0] errors_reg
);

  localparam CHIPS = 25;
  localparam HYPOTHESES = 50;
  localparam GROUP_BITS = 5;
  localparam GROUPS = 5;
  localparam GROUP_COUNT_W = 3;
  localparam COUNT_W = 5;
  localparam PAIRS = 100;
  localparam BLOCK = 10;
  localparam BLOCKS = 10;
  localparam INDEX_W = 7;
  localparam [24:0] ALTERNATE = 25'h0AAAAAA;

  // stage valids
  reg valid1_reg;
  reg valid2_reg;
  reg valid3_reg;
  reg valid4_reg;
  reg valid5_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      valid3_reg <= 1'b0;
      valid4_reg <= 1'b0;
      valid5_reg <= 1'b0;
    end else begin
      valid1_reg <= in_valid;
      valid2_reg <= valid1_reg;
      valid3_reg <= valid2_reg;
      valid4_reg <= valid3_reg;
      valid5_reg <= valid4_reg;
    end
  end

  // settings held for the beat
  reg [2:0] max_errors_reg;
  reg       step_off_reg;
  reg [4:0] phase_reg;
  reg [4:0] epoch_reg;
  reg       pol_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      max_errors_reg <= in_max_errors;
      step_off_reg   <= in_step_off;
      phase_reg      <= in_phase;
      epoch_reg      <= in_epoch;
      pol_reg        <= in_pol;
    end
  end

  // mismatch vectors and five-bit group counts
  wire [HYPOTHESES*GROUPS*GROUP_COUNT_W-1:0] group_count;
  reg  [HYPOTHESES*GROUPS*GROUP_COUNT_W-1:0] group_count_reg;

  genvar hyp;
  genvar chip;
  genvar group;
  generate
    for (hyp = 0; hyp < HYPOTHESES; hyp = hyp + 1) begin : g_hyp
      wire [CHIPS-1:0] rotated;
      wire [CHIPS-1:0] mismatch;

      for (chip = 0; chip < CHIPS; chip = chip + 1) begin : g_chip
        assign rotated[chip] = in_code[((hyp%CHIPS)+chip)%CHIPS];
      end

      assign mismatch = in_hist ^ rotated ^ ((hyp >= CHIPS) ? ALTERNATE : {CHIPS{1'b0}});

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        assign group_count[(hyp*GROUPS+group)*GROUP_COUNT_W+:GROUP_COUNT_W] =
            {2'b00, mismatch[GROUP_BITS*group]} + {2'b00, mismatch[GROUP_BITS*group+1]} +
            {2'b00, mismatch[GROUP_BITS*group+2]} + {2'b00, mismatch[GROUP_BITS*group+3]} +
            {2'b00, mismatch[GROUP_BITS*group+4]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (in_valid) begin
      group_count_reg <= group_count;
    end
  end

  // hypothesis counts
  reg     [HYPOTHESES*COUNT_W-1:0] count_reg;
  reg     [HYPOTHESES*COUNT_W-1:0] count_next;
  integer                          h;
  integer                          g;

  always @* begin
    count_next = {HYPOTHESES * COUNT_W{1'b0}};
    for (h = 0; h < HYPOTHESES; h = h + 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        count_next[h*COUNT_W+:COUNT_W] = count_next[h*COUNT_W+:COUNT_W] +
            {2'b00, group_count_reg[(h*GROUPS+g)*GROUP_COUNT_W+:GROUP_COUNT_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      count_reg <= count_next;
    end
  end

  // matches of both polarities
  reg  [  PAIRS-1:0] match_reg;
  reg  [  PAIRS-1:0] match_next;
  reg  [COUNT_W-1:0] phase_count_reg;
  wire [COUNT_W-1:0] high_limit = CHIPS[COUNT_W-1:0] - {2'b00, max_errors_reg};

  always @* begin
    for (h = 0; h < HYPOTHESES; h = h + 1) begin
      match_next[2*h]   = count_reg[h*COUNT_W+:COUNT_W] <= {2'b00, max_errors_reg};
      match_next[2*h+1] = count_reg[h*COUNT_W+:COUNT_W] >= high_limit;
      if (h >= CHIPS && step_off_reg) begin
        match_next[2*h]   = 1'b0;
        match_next[2*h+1] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (valid2_reg) begin
      match_reg       <= match_next;
      phase_count_reg <= count_reg[phase_reg*COUNT_W+:COUNT_W];
    end
  end

  // block reduction
  reg     [        BLOCKS-1:0] block_any_next;
  reg     [        BLOCKS-1:0] block_multi_next;
  reg     [BLOCKS*INDEX_W-1:0] block_index_next;
  reg     [        BLOCKS-1:0] block_any_reg;
  reg     [        BLOCKS-1:0] block_multi_reg;
  reg     [BLOCKS*INDEX_W-1:0] block_index_reg;
  reg     [       INDEX_W-1:0] pair;
  integer                      b;
  integer                      i;

  always @* begin
    block_any_next   = {BLOCKS{1'b0}};
    block_multi_next = {BLOCKS{1'b0}};
    block_index_next = {BLOCKS * INDEX_W{1'b0}};
    pair             = {INDEX_W{1'b0}};
    for (b = 0; b < BLOCKS; b = b + 1) begin
      for (i = 0; i < BLOCK; i = i + 1) begin
        block_multi_next[b] = block_multi_next[b] | (block_any_next[b] & match_reg[BLOCK*b+i]);
        block_any_next[b]   = block_any_next[b] | match_reg[BLOCK*b+i];
        if (match_reg[BLOCK*b+i]) begin
          block_index_next[b*INDEX_W+:INDEX_W] = block_index_next[b*INDEX_W+:INDEX_W] | pair;
        end
        pair = pair + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (valid3_reg) begin
      block_any_reg   <= block_any_next;
      block_multi_reg <= block_multi_next;
      block_index_reg <= block_index_next;
    end
  end

  // final reduction
  reg               any_next;
  reg               multi_next;
  reg [INDEX_W-1:0] index_next;
  reg               pair_unique_reg;
  reg [INDEX_W-1:0] index_reg;
  reg [COUNT_W-1:0] out_count_reg;

  always @* begin
    any_next   = 1'b0;
    multi_next = 1'b0;
    index_next = {INDEX_W{1'b0}};
    for (b = 0; b < BLOCKS; b = b + 1) begin
      multi_next = multi_next | block_multi_reg[b] | (any_next & block_any_reg[b]);
      any_next   = any_next | block_any_reg[b];
      index_next = index_next | block_index_reg[b*INDEX_W+:INDEX_W];
    end
  end

  always @(posedge clk) begin
    if (valid4_reg) begin
      pair_unique_reg <= any_next && !multi_next;
      index_reg       <= index_next;
      out_count_reg   <= phase_count_reg;
    end
  end

  // offset of the match
  wire [5:0] found_hyp = index_reg[6:1];
  wire       found_half = found_hyp >= CHIPS;
  wire [4:0] found_r = found_half ? found_hyp[4:0] - CHIPS[4:0] : found_hyp[4:0];
  wire [5:0] found_diff = {1'b0, found_r} - {1'b0, epoch_reg} - 6'd1;

  always @(posedge clk) begin
    if (valid5_reg) begin
      unique_reg     <= pair_unique_reg;
      found_half_reg <= found_half;
      found_pol_reg  <= index_reg[0];
      found_d_reg    <= found_diff[5] ? found_diff[4:0] + CHIPS[4:0] : found_diff[4:0];
      errors_reg     <= pol_reg ? CHIPS[4:0] - out_count_reg : out_count_reg;
    end
  end

endmodule
