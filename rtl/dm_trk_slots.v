module dm_trk_slots #(
    parameter ENGINES = 4
) (
    input                        clk,
    input                        rst_n,
    input      [    ENGINES-1:0] dump_valid,
    input      [  5*ENGINES-1:0] dump_channel,
    input      [619*ENGINES-1:0] dump_entry,
    input      [  4*ENGINES-1:0] dump_run,
    input                        core_ready,
    input                        feed_hold,
    input      [    ENGINES-1:0] restart_valid,
    input      [  5*ENGINES-1:0] restart_channel,
    input      [  4*ENGINES-1:0] restart_run,
    output     [  8*ENGINES-1:0] restart_hit,
    output reg                   disp_valid,
    output reg [            4:0] disp_channel,
    output     [          618:0] disp_entry,
    output                       disp_stale,
    output     [  8*ENGINES-1:0] stale,
    output reg [ 80*ENGINES-1:0] slot_tags,
    output reg [    ENGINES-1:0] overrun,
    output reg [  5*ENGINES-1:0] overrun_channel
);

  `include "dm_defs.vh"

  localparam NCH = 8 * ENGINES;
  localparam EW = 619;
  localparam START_BIT = 611 + `DM_DUMP_START;
  localparam CHW = (ENGINES == 1) ? 3 : 5;
  localparam [3:0] READ_GAP = 4'd15;

  // dump input registers
  reg [ENGINES-1:0] in_valid_reg;
  reg [5*ENGINES-1:0] in_channel_reg;
  reg [EW*ENGINES-1:0] in_entry_reg;
  reg [4*ENGINES-1:0] in_run_reg;

  // per-channel entry state
  reg [NCH-1:0] occ0_reg;
  reg [NCH-1:0] occ1_reg;
  reg [NCH-1:0] older_reg;

  // scheduler
  reg [4:0] pointer_reg;
  reg wait_core_reg;
  reg read_pending_reg;
  reg [1:0] read_engine_reg;
  reg [3:0] gap_reg;
  reg [NCH-1:0] occ0_next;
  reg [NCH-1:0] occ1_next;
  reg [NCH-1:0] older_next;
  reg [ENGINES-1:0] overrun_next;
  reg [5*ENGINES-1:0] overrun_channel_next;

  // run tags and stale bits
  reg [NCH-1:0] start0_reg;
  reg [NCH-1:0] start1_reg;
  reg [3:0] tag0_reg[0:NCH-1];
  reg [3:0] tag1_reg[0:NCH-1];
  reg [3:0] run_reg[0:NCH-1];
  reg [NCH-1:0] stale_reg;
  reg read_stale_reg;
  reg read_start_reg;
  reg disp_stale_reg;
  reg disp_start_reg;
  reg [NCH-1:0] start0_next;
  reg [NCH-1:0] start1_next;
  reg [NCH-1:0] stale_next;

  // each engine announces the accepted commands of its own channels
  genvar hit;
  generate
    for (hit = 0; hit < NCH; hit = hit + 1) begin : g_restart
      localparam [4:0] CHANNEL_ID = hit;
      assign restart_hit[hit] = restart_valid[hit/8] && restart_channel[5*(hit/8)+:5] == CHANNEL_ID;

      always @(posedge clk) begin
        if (!rst_n) begin
          run_reg[hit] <= 4'd0;
        end else if (restart_hit[hit]) begin
          run_reg[hit] <= restart_run[4*(hit/8)+:4];
        end
      end
    end
  endgenerate

  wire [ENGINES-1:0] ram_en;
  wire [ENGINES-1:0] ram_we;
  wire [4*ENGINES-1:0] ram_addr;
  wire [EW*ENGINES-1:0] ram_rdata;
  wire [ENGINES-1:0] write_go;
  wire [ENGINES-1:0] write_entry;

  wire [4:0] pointer_channel = pointer_reg;
  wire [CHW-1:0] pointer_index = pointer_reg[CHW-1:0];
  wire pointer_ready = occ0_reg[pointer_index] | occ1_reg[pointer_index];
  wire                  pointer_entry = (occ0_reg[pointer_index] & occ1_reg[pointer_index]) ?
                                        older_reg[pointer_index] : occ1_reg[pointer_index];
  wire [1:0] pointer_engine = ENGINES == 1 ? 2'd0 : pointer_channel[4:3];
  wire pointer_start = pointer_entry ? start1_reg[pointer_index] : start0_reg[pointer_index];
  wire [3:0] pointer_tag = pointer_entry ? tag1_reg[pointer_index] : tag0_reg[pointer_index];
  wire pointer_old = pointer_tag != run_reg[pointer_index];
  wire pointer_stale = pointer_old | restart_hit[pointer_index] |
                       (stale_reg[pointer_index] & ~pointer_start);
  reg engine_busy;
  integer b;
  always @(*) begin
    engine_busy = 1'b0;
    for (b = 0; b < ENGINES; b = b + 1) begin
      if (pointer_engine == b[1:0]) begin
        engine_busy = write_go[b];
      end
    end
  end
  // Reads are at least 16 cycles apart, so the dump feed never carries two
  // dumps closer than that, even for back-to-back partial dumps.
  wire gap_done = gap_reg == 4'd0;
  // While dm_sync holds the feed, no read starts and the pointer is held.
  wire read_go = core_ready & ~feed_hold & ~wait_core_reg & ~read_pending_reg & pointer_ready &
                 ~engine_busy & gap_done;
  wire scan_go = core_ready & ~feed_hold & ~wait_core_reg & ~read_pending_reg & ~pointer_ready;

  // input capture
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= {ENGINES{1'b0}};
    end else begin
      in_valid_reg <= dump_valid;
    end
    in_channel_reg <= dump_channel;
    in_entry_reg   <= dump_entry;
    in_run_reg     <= dump_run;
  end

  // entry allocation
  wire [ENGINES-1:0] write_replace;
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      wire [CHW-1:0] channel = in_channel_reg[5*engine+:CHW];
      wire           free0 = ~occ0_reg[channel];
      wire           free1 = ~occ1_reg[channel];
      wire           is_read = read_go & (pointer_engine == engine);
      wire           start_in = in_entry_reg[EW*engine+START_BIT];
      wire           older = older_reg[channel];
      wire           newer_start = older ? start0_reg[channel] : start1_reg[channel];
      wire           older_start = older ? start1_reg[channel] : start0_reg[channel];

      // A START dump never waits for a free entry. It takes the newest entry that
      // does not hold a START, so the restart always reaches the loops.
      wire           victim = (newer_start & ~older_start) ? older : ~older;
      assign write_replace[engine] = in_valid_reg[engine] & ~free0 & ~free1 & start_in;
      assign write_go[engine] = in_valid_reg[engine] & (free0 | free1 | start_in);
      assign write_entry[engine] = write_replace[engine] ? victim : ~free0;
      assign ram_en[engine] = write_go[engine] | is_read;
      assign ram_we[engine] = write_go[engine];
      assign ram_addr[4*engine+:4] = write_go[engine] ? {channel[2:0], write_entry[engine]} :
                                                        {pointer_channel[2:0], pointer_entry};

      dm_ram_sp #(
          .WIDTH     (EW),
          .DEPTH     (16),
          .ADDR_WIDTH(4)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[engine]),
          .we   (ram_we[engine]),
          .addr (ram_addr[4*engine+:4]),
          .wdata(in_entry_reg[EW*engine+:EW]),
          .rdata(ram_rdata[EW*engine+:EW])
      );
    end
  endgenerate

  // occupancy update
  integer           e;
  reg     [CHW-1:0] write_channel;
  always @(*) begin
    occ0_next            = occ0_reg;
    occ1_next            = occ1_reg;
    older_next           = older_reg;
    overrun_next         = {ENGINES{1'b0}};
    overrun_channel_next = in_channel_reg;
    start0_next          = start0_reg;
    start1_next          = start1_reg;
    stale_next           = stale_reg | restart_hit;
    write_channel        = {CHW{1'b0}};
    if (disp_valid && disp_start_reg && !disp_stale) begin
      stale_next[disp_channel[CHW-1:0]] = 1'b0;
    end
    if (read_go) begin
      if (pointer_entry) begin
        occ1_next[pointer_index] = 1'b0;
      end else begin
        occ0_next[pointer_index] = 1'b0;
      end
    end
    for (e = 0; e < ENGINES; e = e + 1) begin
      if (in_valid_reg[e]) begin
        write_channel = in_channel_reg[5*e+:CHW];
        if (write_go[e]) begin
          if (write_entry[e]) begin
            occ1_next[write_channel]   = 1'b1;
            older_next[write_channel]  = 1'b0;
            start1_next[write_channel] = in_entry_reg[EW*e+START_BIT];
          end else begin
            occ0_next[write_channel]   = 1'b1;
            older_next[write_channel]  = 1'b1;
            start0_next[write_channel] = in_entry_reg[EW*e+START_BIT];
          end
        end
        if (!write_go[e] || write_replace[e]) begin
          overrun_next[e] = 1'b1;
        end
      end
    end
  end

  // entry tags
  integer t;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < NCH; t = t + 1) begin
        tag0_reg[t] <= 4'd0;
        tag1_reg[t] <= 4'd0;
      end
    end else begin
      for (t = 0; t < ENGINES; t = t + 1) begin
        if (write_go[t]) begin
          if (write_entry[t]) begin
            tag1_reg[in_channel_reg[5*t+:CHW]] <= in_run_reg[4*t+:4];
          end else begin
            tag0_reg[in_channel_reg[5*t+:CHW]] <= in_run_reg[4*t+:4];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      occ0_reg         <= {NCH{1'b0}};
      occ1_reg         <= {NCH{1'b0}};
      older_reg        <= {NCH{1'b0}};
      pointer_reg      <= 5'd0;
      wait_core_reg    <= 1'b0;
      read_pending_reg <= 1'b0;
      read_engine_reg  <= 2'd0;
      gap_reg          <= 4'd0;
      disp_valid       <= 1'b0;
      disp_channel     <= 5'd0;
      overrun          <= {ENGINES{1'b0}};
      overrun_channel  <= {5 * ENGINES{1'b0}};
      start0_reg       <= {NCH{1'b0}};
      start1_reg       <= {NCH{1'b0}};
      stale_reg        <= {NCH{1'b0}};
      read_stale_reg   <= 1'b0;
      read_start_reg   <= 1'b0;
      disp_stale_reg   <= 1'b0;
      disp_start_reg   <= 1'b0;
    end else begin
      occ0_reg        <= occ0_next;
      occ1_reg        <= occ1_next;
      older_reg       <= older_next;
      start0_reg      <= start0_next;
      start1_reg      <= start1_next;
      stale_reg       <= stale_next;
      overrun         <= overrun_next;
      overrun_channel <= overrun_channel_next;
      if (read_go | scan_go) begin
        pointer_reg <= (pointer_reg == NCH - 1) ? 5'd0 : pointer_reg + 5'd1;
      end
      read_pending_reg <= read_go;
      if (read_go) begin
        gap_reg <= READ_GAP;
      end else if (!gap_done) begin
        gap_reg <= gap_reg - 4'd1;
      end
      if (read_go) begin
        read_engine_reg <= pointer_engine;
        disp_channel    <= pointer_channel;
        read_stale_reg  <= pointer_stale;
        read_start_reg  <= pointer_start;
      end
      if (read_pending_reg) begin
        disp_stale_reg <= read_stale_reg | restart_hit[disp_channel[CHW-1:0]];
        disp_start_reg <= read_start_reg;
      end
      disp_valid <= read_pending_reg;
      if (read_go) begin
        wait_core_reg <= 1'b1;
      end else if (!core_ready) begin
        wait_core_reg <= 1'b0;
      end
    end
  end

  // entry state for the engines' run-tag check
  integer h;
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_tags <= {80 * ENGINES{1'b0}};
    end else begin
      for (h = 0; h < NCH; h = h + 1) begin
        slot_tags[10*h+:10] <= {occ1_reg[h], tag1_reg[h], occ0_reg[h], tag0_reg[h]};
      end
    end
  end

  // read data, registered before the core
  reg [EW-1:0] read_data;
  integer r;
  always @(*) begin
    read_data = ram_rdata[EW-1:0];
    for (r = 0; r < ENGINES; r = r + 1) begin
      if (read_engine_reg == r[1:0]) begin
        read_data = ram_rdata[EW*r+:EW];
      end
    end
  end

  reg [EW-1:0] entry_reg;
  always @(posedge clk) begin
    if (read_pending_reg) begin
      entry_reg <= read_data;
    end
  end

  // A restart in the dispatch cycle still counts, so no dump of the old run
  // starts a full run once the engine has accepted the command.
  assign disp_stale = disp_stale_reg | restart_hit[disp_channel[CHW-1:0]];
  assign disp_entry = entry_reg;
  assign stale = stale_reg;

endmodule
