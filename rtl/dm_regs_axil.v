module dm_regs_axil (
    input clk,
    input rst_n,

    input         s_axil_awvalid,
    output        s_axil_awready,
    input  [16:0] s_axil_awaddr,
    input  [ 2:0] s_axil_awprot,
    input         s_axil_wvalid,
    output        s_axil_wready,
    input  [31:0] s_axil_wdata,
    input  [ 3:0] s_axil_wstrb,
    output        s_axil_bvalid,
    input         s_axil_bready,
    output [ 1:0] s_axil_bresp,
    input         s_axil_arvalid,
    output        s_axil_arready,
    input  [16:0] s_axil_araddr,
    input  [ 2:0] s_axil_arprot,
    output        s_axil_rvalid,
    input         s_axil_rready,
    output [31:0] s_axil_rdata,
    output [ 1:0] s_axil_rresp,

    input [63:0] sample_index,

    output        cm_valid,
    input         cm_ready,
    output        cm_write,
    output [13:0] cm_addr,
    output [31:0] cm_wdata,
    input         cm_rvalid,
    input  [31:0] cm_rdata,

    output        reg_wr_valid,
    output [14:0] reg_wr_addr,
    output [31:0] reg_wr_data,
    output [63:0] reg_wr_index,
    input         reg_wr_hit,
    input         reg_wr_error,
    input         reg_wr_wait,
    output        reg_rd_valid,
    output [14:0] reg_rd_addr,
    input  [31:0] reg_rd_data,
    input         reg_rd_hit
);

  `include "dm_defs.vh"

  localparam RESP_OKAY = 2'b00;
  localparam RESP_SLVERR = 2'b10;
  localparam WORD_W = 15;
  localparam CODE_WORD_W = `DM_CODE_ADDR_W;
  localparam [CODE_WORD_W-1:0] CODE_WORDS = `DM_CODE_WORDS;
  localparam FULL_STROBE = 4'b1111;

  // the window is the lower half of the space
  function is_code;
    input [WORD_W-1:0] word;
    begin
      is_code = ~word[WORD_W-1];
    end
  endfunction

  function code_in_range;
    input [CODE_WORD_W-1:0] word;
    begin
      code_in_range = word < CODE_WORDS;
    end
  endfunction

  // write address and data holding registers
  reg aw_ready_reg;
  reg aw_ready_next;
  reg aw_full_reg;
  reg aw_full_next;
  reg [WORD_W-1:0] aw_addr_reg;
  reg w_ready_reg;
  reg w_ready_next;
  reg w_full_reg;
  reg w_full_next;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;

  // write execute stage
  reg ex_valid_reg;
  reg [WORD_W-1:0] ex_addr_reg;
  reg [31:0] ex_data_reg;
  reg ex_strobe_ok_reg;
  reg [63:0] ex_index_reg;
  reg ex_waited_reg;

  // write response
  reg wr_busy_reg;
  reg wr_busy_next;
  reg wr_code_wait_reg;
  reg wr_code_wait_next;
  reg b_valid_reg;
  reg b_valid_next;
  reg [1:0] b_resp_reg;
  reg [1:0] b_resp_next;

  // read pipeline
  reg ar_ready_reg;
  reg ar_ready_next;
  reg rd_busy_reg;
  reg rd_busy_next;
  reg rd_decode_reg;
  reg [WORD_W-1:0] rd_addr_reg;
  reg rd_collect_reg;
  reg rd_code_wait_reg;
  reg rd_code_wait_next;
  reg r_valid_reg;
  reg r_valid_next;
  reg [31:0] r_data_reg;
  reg [31:0] r_data_next;
  reg [1:0] r_resp_reg;
  reg [1:0] r_resp_next;

  // code memory requests
  reg code_rd_pend_reg;
  reg code_rd_pend_next;
  reg [CODE_WORD_W-1:0] code_rd_addr_reg;
  reg code_wr_pend_reg;
  reg code_wr_pend_next;
  reg [CODE_WORD_W-1:0] code_wr_addr_reg;
  reg [31:0] code_wr_data_reg;
  reg code_wr_first_reg;
  reg code_wr_first_next;
  reg cm_valid_reg;
  reg cm_valid_next;
  reg cm_write_reg;
  reg cm_write_next;
  reg [CODE_WORD_W-1:0] cm_addr_reg;
  reg [31:0] cm_wdata_reg;

  // handshakes
  wire aw_handshake = s_axil_awvalid & aw_ready_reg;
  wire w_handshake = s_axil_wvalid & w_ready_reg;
  wire b_handshake = b_valid_reg & s_axil_bready;
  wire ar_handshake = s_axil_arvalid & ar_ready_reg;
  wire r_handshake = r_valid_reg & s_axil_rready;
  wire aw_have = aw_full_reg | aw_handshake;
  wire w_have = w_full_reg | w_handshake;
  wire pair = aw_have & w_have;
  wire cm_accept = cm_valid_reg & cm_ready;

  wire [WORD_W-1:0] pair_addr = aw_full_reg ? aw_addr_reg : s_axil_awaddr[16:2];
  wire [31:0] pair_data = w_full_reg ? w_data_reg : s_axil_wdata;
  wire [3:0] pair_strb = w_full_reg ? w_strb_reg : s_axil_wstrb;

  // execute stage decode
  wire ex_hold = ex_valid_reg & reg_wr_wait;
  wire ex_go = ex_valid_reg & ~reg_wr_wait;
  wire ex_code = is_code(ex_addr_reg);
  wire ex_code_ok = ex_code & code_in_range(ex_addr_reg[CODE_WORD_W-1:0]) & ex_strobe_ok_reg;
  wire code_wr_create = ex_go & ex_code_ok;

  // read decode stage
  wire rd_code = is_code(rd_addr_reg);
  wire rd_code_ok = rd_code & code_in_range(rd_addr_reg[CODE_WORD_W-1:0]);
  wire code_rd_create = rd_decode_reg & rd_code_ok;

  // write channel control
  always @* begin
    aw_full_next = aw_have & ~pair;
    w_full_next = w_have & ~pair;
    wr_busy_next = (wr_busy_reg | pair) & ~b_handshake;
    aw_ready_next = ~aw_full_next & ~wr_busy_next;
    w_ready_next = ~w_full_next & ~wr_busy_next;

    wr_code_wait_next = wr_code_wait_reg;
    b_valid_next = b_valid_reg & ~s_axil_bready;
    b_resp_next = b_resp_reg;
    if (ex_go) begin
      if (ex_code_ok) begin
        wr_code_wait_next = 1'b1;
      end else begin
        b_valid_next = 1'b1;
        if (!ex_code && ex_strobe_ok_reg && reg_wr_hit && !reg_wr_error) begin
          b_resp_next = RESP_OKAY;
        end else begin
          b_resp_next = RESP_SLVERR;
        end
      end
    end
    if (wr_code_wait_reg && cm_accept && cm_write_reg) begin
      wr_code_wait_next = 1'b0;
      b_valid_next = 1'b1;
      b_resp_next = RESP_OKAY;
    end
  end

  // read channel control
  always @* begin
    rd_busy_next = (rd_busy_reg | ar_handshake) & ~r_handshake;
    ar_ready_next = ~rd_busy_next;

    rd_code_wait_next = rd_code_wait_reg;
    r_valid_next = r_valid_reg & ~s_axil_rready;
    r_data_next = r_data_reg;
    r_resp_next = r_resp_reg;
    if (rd_decode_reg && rd_code) begin
      if (rd_code_ok) begin
        rd_code_wait_next = 1'b1;
      end else begin
        r_valid_next = 1'b1;
        r_data_next  = 32'd0;
        r_resp_next  = RESP_SLVERR;
      end
    end
    if (rd_collect_reg) begin
      r_valid_next = 1'b1;
      r_data_next  = reg_rd_hit ? reg_rd_data : 32'd0;
      r_resp_next  = reg_rd_hit ? RESP_OKAY : RESP_SLVERR;
    end
    if (rd_code_wait_reg && cm_rvalid) begin
      rd_code_wait_next = 1'b0;
      r_valid_next = 1'b1;
      r_data_next = cm_rdata;
      r_resp_next = RESP_OKAY;
    end
  end

  // code memory order
  // a read and a write created in the same cycle were accepted in the same
  // cycle, so the read goes first and returns the word before the write
  always @* begin
    code_rd_pend_next  = code_rd_pend_reg | code_rd_create;
    code_wr_pend_next  = code_wr_pend_reg | code_wr_create;
    code_wr_first_next = code_wr_first_reg;
    if (code_wr_create) begin
      code_wr_first_next = ~(code_rd_pend_reg | code_rd_create);
    end

    cm_valid_next = cm_valid_reg & ~cm_ready;
    cm_write_next = cm_write_reg;
    if (!cm_valid_reg || cm_ready) begin
      if (code_wr_pend_reg && (code_wr_first_reg || !code_rd_pend_reg)) begin
        cm_valid_next = 1'b1;
        cm_write_next = 1'b1;
        code_wr_pend_next = code_wr_create;
      end else if (code_rd_pend_reg) begin
        cm_valid_next = 1'b1;
        cm_write_next = 1'b0;
        code_rd_pend_next = code_rd_create;
      end
    end
  end

  // control state
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready_reg <= 1'b0;
      aw_full_reg <= 1'b0;
      w_ready_reg <= 1'b0;
      w_full_reg <= 1'b0;
      ex_valid_reg <= 1'b0;
      ex_waited_reg <= 1'b0;
      wr_busy_reg <= 1'b0;
      wr_code_wait_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      b_resp_reg <= RESP_OKAY;
      ar_ready_reg <= 1'b0;
      rd_busy_reg <= 1'b0;
      rd_decode_reg <= 1'b0;
      rd_collect_reg <= 1'b0;
      rd_code_wait_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      r_resp_reg <= RESP_OKAY;
      code_rd_pend_reg <= 1'b0;
      code_wr_pend_reg <= 1'b0;
      code_wr_first_reg <= 1'b0;
      cm_valid_reg <= 1'b0;
      cm_write_reg <= 1'b0;
    end else begin
      aw_ready_reg <= aw_ready_next;
      aw_full_reg <= aw_full_next;
      w_ready_reg <= w_ready_next;
      w_full_reg <= w_full_next;
      ex_valid_reg <= pair | ex_hold;
      ex_waited_reg <= ex_hold;
      wr_busy_reg <= wr_busy_next;
      wr_code_wait_reg <= wr_code_wait_next;
      b_valid_reg <= b_valid_next;
      b_resp_reg <= b_resp_next;
      ar_ready_reg <= ar_ready_next;
      rd_busy_reg <= rd_busy_next;
      rd_decode_reg <= ar_handshake;
      rd_collect_reg <= rd_decode_reg & ~rd_code;
      rd_code_wait_reg <= rd_code_wait_next;
      r_valid_reg <= r_valid_next;
      r_resp_reg <= r_resp_next;
      code_rd_pend_reg <= code_rd_pend_next;
      code_wr_pend_reg <= code_wr_pend_next;
      code_wr_first_reg <= code_wr_first_next;
      cm_valid_reg <= cm_valid_next;
      cm_write_reg <= cm_write_next;
    end
  end

  // datapath
  always @(posedge clk) begin
    if (aw_handshake) begin
      aw_addr_reg <= s_axil_awaddr[16:2];
    end
    if (w_handshake) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (pair) begin
      ex_addr_reg <= pair_addr;
      ex_data_reg <= pair_data;
      ex_strobe_ok_reg <= pair_strb == FULL_STROBE;
      ex_index_reg <= sample_index;
    end
    if (ar_handshake) begin
      rd_addr_reg <= s_axil_araddr[16:2];
    end
    r_data_reg <= r_data_next;
    if (code_rd_create) begin
      code_rd_addr_reg <= rd_addr_reg[CODE_WORD_W-1:0];
    end
    if (code_wr_create) begin
      code_wr_addr_reg <= ex_addr_reg[CODE_WORD_W-1:0];
      code_wr_data_reg <= ex_data_reg;
    end
    if (!cm_valid_reg || cm_ready) begin
      if (code_wr_pend_reg && (code_wr_first_reg || !code_rd_pend_reg)) begin
        cm_addr_reg  <= code_wr_addr_reg;
        cm_wdata_reg <= code_wr_data_reg;
      end else if (code_rd_pend_reg) begin
        cm_addr_reg <= code_rd_addr_reg;
      end
    end
  end

  // the flops clear at the first edge of reset, so the handshake outputs are
  // also gated with rst_n to keep them low in the first cycle of a reset
  assign s_axil_awready = aw_ready_reg & rst_n;
  assign s_axil_wready = w_ready_reg & rst_n;
  assign s_axil_bvalid = b_valid_reg & rst_n;
  assign s_axil_bresp = b_resp_reg;
  assign s_axil_arready = ar_ready_reg & rst_n;
  assign s_axil_rvalid = r_valid_reg & rst_n;
  assign s_axil_rdata = r_data_reg;
  assign s_axil_rresp = r_resp_reg;

  assign cm_valid = cm_valid_reg & rst_n;
  assign cm_write = cm_write_reg;
  assign cm_addr = cm_addr_reg;
  assign cm_wdata = cm_wdata_reg;

  // a write that waited takes the sample index of the cycle it is performed in
  assign reg_wr_valid = ex_go & ~ex_code & ex_strobe_ok_reg;
  assign reg_wr_addr = ex_addr_reg;
  assign reg_wr_data = ex_data_reg;
  assign reg_wr_index = ex_waited_reg ? sample_index : ex_index_reg;
  assign reg_rd_valid = rd_decode_reg & ~rd_code;
  assign reg_rd_addr = rd_addr_reg;

  // byte lanes and protection are not decoded
  wire unused_request = ^{s_axil_awaddr[1:0], s_axil_awprot, s_axil_araddr[1:0], s_axil_arprot};

endmodule
