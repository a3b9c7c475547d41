module dm_trk_slots #(
    parameter ENGINES = 4
) (
    input                        clk,
    input                        rst_n,
    input      [    ENGINES-1:0] dump_valid,
    input      [  5*ENGINES-1:0] dump_channel,
    input      [619*ENGINES-1:0] dump_entry,
    input                        core_ready,
    output reg                   disp_valid,
    output reg [            4:0] disp_channel,
    output     [          618:0] disp_entry,
    output reg [    ENGINES-1:0] overrun,
    output reg [  5*ENGINES-1:0] overrun_channel
);

  localparam NCH = 8 * ENGINES;
  localparam EW = 619;
  localparam CHW = (ENGINES == 1) ? 3 : 5;
  localparam [3:0] READ_GAP = 4'd15;

  // dump input registers
  reg [ENGINES-1:0] in_valid_reg;
  reg [5*ENGINES-1:0] in_channel_reg;
  reg [EW*ENGINES-1:0] in_entry_reg;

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
  wire read_go = core_ready & ~wait_core_reg & ~read_pending_reg & pointer_ready & ~engine_busy &
                 gap_done;
  wire scan_go = core_ready & ~wait_core_reg & ~read_pending_reg & ~pointer_ready;

  // input capture
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= {ENGINES{1'b0}};
    end else begin
      in_valid_reg <= dump_valid;
    end
    in_channel_reg <= dump_channel;
    in_entry_reg   <= dump_entry;
  end

  // entry allocation
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      wire [CHW-1:0] channel = in_channel_reg[5*engine+:CHW];
      wire           free0 = ~occ0_reg[channel];
      wire           free1 = ~occ1_reg[channel];
      wire           is_read = read_go & (pointer_engine == engine);
      assign write_go[engine] = in_valid_reg[engine] & (free0 | free1);
      assign write_entry[engine] = ~free0;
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
  integer e;
  always @(*) begin
    occ0_next            = occ0_reg;
    occ1_next            = occ1_reg;
    older_next           = older_reg;
    overrun_next         = {ENGINES{1'b0}};
    overrun_channel_next = in_channel_reg;
    if (read_go) begin
      if (pointer_entry) begin
        occ1_next[pointer_index] = 1'b0;
      end else begin
        occ0_next[pointer_index] = 1'b0;
      end
    end
    for (e = 0; e < ENGINES; e = e + 1) begin
      if (in_valid_reg[e]) begin
        if (write_go[e]) begin
          if (write_entry[e]) begin
            occ1_next[in_channel_reg[5*e+:CHW]]  = 1'b1;
            older_next[in_channel_reg[5*e+:CHW]] = 1'b0;
          end else begin
            occ0_next[in_channel_reg[5*e+:CHW]]  = 1'b1;
            older_next[in_channel_reg[5*e+:CHW]] = 1'b1;
          end
        end else begin
          overrun_next[e] = 1'b1;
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
    end else begin
      occ0_reg        <= occ0_next;
      occ1_reg        <= occ1_next;
      older_reg       <= older_next;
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
      end
      disp_valid <= read_pending_reg;
      if (read_go) begin
        wait_core_reg <= 1'b1;
      end else if (!core_ready) begin
        wait_core_reg <= 1'b0;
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

  assign disp_entry = entry_reg;

endmodule
