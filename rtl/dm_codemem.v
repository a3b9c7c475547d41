module dm_codemem #(
    parameter ENGINES = 4
) (
    input                   clk,
    input                   rst_n,
    input  [   ENGINES-1:0] s_eng_valid,
    output [   ENGINES-1:0] s_eng_ready,
    input  [14*ENGINES-1:0] s_eng_addr,
    output [   ENGINES-1:0] s_eng_rvalid,
    output [32*ENGINES-1:0] s_eng_rdata,
    input                   s_acq_valid,
    output                  s_acq_ready,
    input  [          13:0] s_acq_addr,
    output                  s_acq_rvalid,
    output [          31:0] s_acq_rdata,
    input                   cm_valid,
    output                  cm_ready,
    input                   cm_write,
    input  [          13:0] cm_addr,
    input  [          31:0] cm_wdata,
    output                  cm_rvalid,
    output [          31:0] cm_rdata
);

  `include "dm_defs.vh"

  localparam ADDR_W = `DM_CODE_ADDR_W;
  localparam CLIENTS = ENGINES + 2;
  localparam ACQ = ENGINES;
  localparam FIRMWARE = ENGINES + 1;
  localparam POINTER_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam ENGINE_SLOTS = 1 << POINTER_W;
  localparam [ADDR_W-1:0] WORDS = `DM_CODE_WORDS;
  localparam LAST_ENGINE_INDEX = ENGINES - 1;
  localparam [POINTER_W-1:0] LAST_ENGINE = LAST_ENGINE_INDEX[POINTER_W-1:0];

  // arbitration state
  reg  [      POINTER_W-1:0] last_engine_reg;
  reg                        last_firmware_reg;

  // access pipeline
  reg                        ram_en_reg;
  reg                        ram_we_reg;
  reg  [         ADDR_W-1:0] ram_addr_reg;
  reg  [               31:0] ram_wdata_reg;
  reg  [        CLIENTS-1:0] read_reg;
  reg  [        CLIENTS-1:0] data_reg;
  reg                        zero_reg;
  reg                        zero_data_reg;
  reg  [        CLIENTS-1:0] rvalid_reg;
  reg  [               31:0] rdata_reg;

  reg  [        ENGINES-1:0] engine_grant;
  reg  [      POINTER_W-1:0] engine_choice;
  reg  [      POINTER_W-1:0] candidate;
  reg                        acq_grant;
  reg                        firmware_grant;
  reg  [         ADDR_W-1:0] grant_addr;
  reg                        grant_write;

  wire [               31:0] ram_rdata;
  wire                       any_engine = |s_eng_valid;

  // engine requests padded to every pointer value, so a pointer never
  // selects past the last engine
  wire [   ENGINE_SLOTS-1:0] slot_valid;
  wire [14*ENGINE_SLOTS-1:0] slot_addr;

  generate
    if (ENGINE_SLOTS > ENGINES) begin : g_pad
      assign slot_valid = {{(ENGINE_SLOTS - ENGINES) {1'b0}}, s_eng_valid};
      assign slot_addr  = {{(14 * (ENGINE_SLOTS - ENGINES)) {1'b0}}, s_eng_addr};
    end else begin : g_full
      assign slot_valid = s_eng_valid;
      assign slot_addr  = s_eng_addr;
    end
  endgenerate

  integer i;
  integer position;

  // engines first in turn, then acquisition and firmware alternately
  always @* begin
    engine_grant  = {ENGINES{1'b0}};
    engine_choice = last_engine_reg;
    for (i = ENGINES; i >= 1; i = i - 1) begin
      position = {{(32 - POINTER_W) {1'b0}}, last_engine_reg} + i;
      if (position >= ENGINES) begin
        position = position - ENGINES;
      end
      candidate = position[POINTER_W-1:0];
      if (slot_valid[candidate]) begin
        engine_choice = candidate;
      end
    end
    for (i = 0; i < ENGINES; i = i + 1) begin
      engine_grant[i] = rst_n && any_engine && (engine_choice == i[POINTER_W-1:0]);
    end
    acq_grant = rst_n && !any_engine && s_acq_valid && !(cm_valid && !last_firmware_reg);
    firmware_grant = rst_n && !any_engine && cm_valid && !acq_grant;
    grant_addr = cm_addr;
    grant_write = firmware_grant && cm_write;
    if (any_engine) begin
      grant_addr = slot_addr[engine_choice*14+:14];
    end else if (acq_grant) begin
      grant_addr = s_acq_addr;
    end
  end

  assign s_eng_ready = engine_grant;
  assign s_acq_ready = acq_grant;
  assign cm_ready = firmware_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_engine_reg   <= LAST_ENGINE;
      last_firmware_reg <= 1'b0;
    end else begin
      if (any_engine) begin
        last_engine_reg <= engine_choice;
      end
      if (acq_grant) begin
        last_firmware_reg <= 1'b0;
      end else if (firmware_grant) begin
        last_firmware_reg <= 1'b1;
      end
    end
  end

  // ram access
  always @(posedge clk) begin
    if (!rst_n) begin
      ram_en_reg <= 1'b0;
      ram_we_reg <= 1'b0;
      read_reg   <= {CLIENTS{1'b0}};
      data_reg   <= {CLIENTS{1'b0}};
      rvalid_reg <= {CLIENTS{1'b0}};
    end else begin
      ram_en_reg <= (any_engine || acq_grant || firmware_grant) && (grant_addr < WORDS);
      ram_we_reg <= grant_write;
      read_reg   <= {firmware_grant && !cm_write, acq_grant, engine_grant};
      data_reg   <= read_reg;
      rvalid_reg <= data_reg;
    end
  end

  always @(posedge clk) begin
    ram_addr_reg <= grant_addr;
    ram_wdata_reg <= cm_wdata;
    zero_reg <= (grant_addr >= WORDS);
    zero_data_reg <= zero_reg;
    if (|data_reg) begin
      rdata_reg <= zero_data_reg ? 32'd0 : ram_rdata;
    end
  end

  dm_ram_sp #(
      .WIDTH     (32),
      .DEPTH     (`DM_CODE_WORDS),
      .ADDR_WIDTH(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en_reg),
      .we   (ram_we_reg),
      .addr (ram_addr_reg),
      .wdata(ram_wdata_reg),
      .rdata(ram_rdata)
  );

  assign s_eng_rvalid = rvalid_reg[ENGINES-1:0];
  assign s_eng_rdata = {ENGINES{rdata_reg}};
  assign s_acq_rvalid = rvalid_reg[ACQ];
  assign s_acq_rdata = rdata_reg;
  assign cm_rvalid = rvalid_reg[FIRMWARE];
  assign cm_rdata = rdata_reg;

endmodule
