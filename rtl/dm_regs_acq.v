module dm_regs_acq (
    input clk,
    input rst_n,

    input             reg_wr_valid,
    input      [14:0] reg_wr_addr,
    input      [31:0] reg_wr_data,
    input      [63:0] reg_wr_index,
    output            reg_wr_hit,
    output            reg_wr_error,
    output            reg_wr_wait,
    input             reg_rd_valid,
    input      [14:0] reg_rd_addr,
    output reg [31:0] reg_rd_data,
    output reg        reg_rd_hit,

    input global_apply,
    input global_applied,

    output        capture_start,
    output [63:0] capture_index,
    output [ 2:0] capture_dwells,
    output        search_start,
    output [ 7:0] search_slot_a,
    output [ 7:0] search_slot_b,
    output        search_two_codes,
    output        search_bpsk,
    output        search_flip,
    output [31:0] search_centre,
    output [63:0] acq_cmd_index,
    output [ 5:0] acq_half_span,
    output [ 2:0] acq_dwells,
    input         twiddle_ready,
    input         capture_busy,
    input         search_busy,
    input         capture_done,
    input         search_done,
    input         cmd_refused,
    input         capture_late,
    input         acq_cmd_hold
);

  // 0x10400 to 0x105ff in words
  localparam [7:0] TAG_ACQ = 8'h82;

  localparam [6:0] OFF_ACQ_CMD = 7'h00;
  localparam [6:0] OFF_ACQ_STATUS = 7'h01;
  localparam [6:0] OFF_ACQ_CAPTURE_LO = 7'h02;
  localparam [6:0] OFF_ACQ_CAPTURE_HI = 7'h03;
  localparam [6:0] OFF_ACQ_CAPTURE_DWELLS = 7'h04;
  localparam [6:0] OFF_ACQ_SEARCH = 7'h05;
  localparam [6:0] OFF_ACQ_CENTRE = 7'h06;
  localparam [6:0] OFF_ACQ_SPAN = 7'h07;
  localparam [6:0] OFF_ACQ_DWELLS = 7'h08;

  // command and status bits
  localparam ACQ_CMD_CAPTURE = 0;
  localparam ACQ_CMD_SEARCH = 1;
  localparam ACQ_TWIDDLE_READY = 0;
  localparam ACQ_CAPTURE_BUSY = 1;
  localparam ACQ_SEARCH_BUSY = 2;
  localparam ACQ_CAPTURE_DONE = 8;
  localparam ACQ_SEARCH_DONE = 9;
  localparam ACQ_REFUSED = 10;
  localparam ACQ_CAPTURE_LATE = 11;

  localparam SPAN_W = 6;
  localparam DWELL_W = 3;
  localparam [SPAN_W-1:0] SPAN_RESET = 6'd0;
  localparam [DWELL_W-1:0] DWELLS_RESET = 3'd1;

  // decode
  wire [7:0] wr_tag = reg_wr_addr[14:7];
  wire [6:0] wr_offset = reg_wr_addr[6:0];
  wire wr_acq = reg_wr_valid && wr_tag == TAG_ACQ;
  wire [7:0] rd_tag = reg_rd_addr[14:7];
  wire [6:0] rd_offset = reg_rd_addr[6:0];

  function mapped;
    input [7:0] tag;
    input [6:0] offset;
    begin
      mapped = tag == TAG_ACQ && offset <= OFF_ACQ_DWELLS;
    end
  endfunction

  function write_to;
    input block;
    input [6:0] offset;
    input [6:0] target;
    begin
      write_to = block && offset == target;
    end
  endfunction

  function keep_flag;
    input flag;
    input clear_write;
    input clear_bit;
    input set;
    begin
      keep_flag = (flag & ~(clear_write & clear_bit)) | set;
    end
  endfunction

  wire acq_cmd_write = write_to(wr_acq, wr_offset, OFF_ACQ_CMD);
  wire acq_cmd_bad = &reg_wr_data[1:0];

  assign reg_wr_hit   = mapped(wr_tag, wr_offset);
  assign reg_wr_error = acq_cmd_write & acq_cmd_bad;

  // decoded from the address alone, because the slave gates reg_wr_valid with it
  assign reg_wr_wait  = acq_cmd_hold && wr_tag == TAG_ACQ && wr_offset == OFF_ACQ_CMD;

  reg capture_start_reg;
  reg search_start_reg;
  reg [63:0] acq_cmd_index_reg;
  reg [63:0] capture_index_reg;
  reg [DWELL_W-1:0] capture_dwells_reg;
  reg [18:0] search_reg;
  reg [31:0] centre_reg;
  reg acq_capture_done_reg;
  reg acq_search_done_reg;
  reg acq_refused_reg;
  reg acq_capture_late_reg;

  // ACQ_SPAN and ACQ_DWELLS of the global shadow set
  reg [SPAN_W-1:0] span_shadow_reg;
  reg [SPAN_W-1:0] span_pend_reg;
  reg [SPAN_W-1:0] span_taken_reg;
  reg [SPAN_W-1:0] span_act_reg;
  reg [DWELL_W-1:0] dwells_shadow_reg;
  reg [DWELL_W-1:0] dwells_pend_reg;
  reg [DWELL_W-1:0] dwells_taken_reg;
  reg [DWELL_W-1:0] dwells_act_reg;

  // global shadow set, applied with the measurement period
  always @(posedge clk) begin
    if (!rst_n) begin
      span_shadow_reg <= SPAN_RESET;
      span_pend_reg <= SPAN_RESET;
      span_act_reg <= SPAN_RESET;
      dwells_shadow_reg <= DWELLS_RESET;
      dwells_pend_reg <= DWELLS_RESET;
      dwells_act_reg <= DWELLS_RESET;
    end else begin
      if (write_to(wr_acq, wr_offset, OFF_ACQ_SPAN)) begin
        span_shadow_reg <= reg_wr_data[SPAN_W-1:0];
      end
      if (write_to(wr_acq, wr_offset, OFF_ACQ_DWELLS)) begin
        dwells_shadow_reg <= reg_wr_data[DWELL_W-1:0];
      end
      if (global_applied) begin
        span_act_reg   <= span_taken_reg;
        dwells_act_reg <= dwells_taken_reg;
      end
      if (global_apply) begin
        span_pend_reg   <= span_shadow_reg;
        dwells_pend_reg <= dwells_shadow_reg;
      end
    end
  end

  always @(posedge clk) begin
    span_taken_reg   <= span_pend_reg;
    dwells_taken_reg <= dwells_pend_reg;
  end

  // acquisition commands
  wire acq_go = acq_cmd_write & ~acq_cmd_bad;
  wire acq_status_write = write_to(wr_acq, wr_offset, OFF_ACQ_STATUS);

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_start_reg <= 1'b0;
      search_start_reg <= 1'b0;
      capture_index_reg <= 64'd0;
      capture_dwells_reg <= DWELLS_RESET;
      search_reg <= 19'd0;
      centre_reg <= 32'd0;
      acq_capture_done_reg <= 1'b0;
      acq_search_done_reg <= 1'b0;
      acq_refused_reg <= 1'b0;
      acq_capture_late_reg <= 1'b0;
    end else begin
      capture_start_reg <= acq_go & reg_wr_data[ACQ_CMD_CAPTURE];
      search_start_reg  <= acq_go & reg_wr_data[ACQ_CMD_SEARCH];
      if (write_to(wr_acq, wr_offset, OFF_ACQ_CAPTURE_LO)) begin
        capture_index_reg[31:0] <= reg_wr_data;
      end
      if (write_to(wr_acq, wr_offset, OFF_ACQ_CAPTURE_HI)) begin
        capture_index_reg[63:32] <= reg_wr_data;
      end
      if (write_to(wr_acq, wr_offset, OFF_ACQ_CAPTURE_DWELLS)) begin
        capture_dwells_reg <= reg_wr_data[DWELL_W-1:0];
      end
      if (write_to(wr_acq, wr_offset, OFF_ACQ_SEARCH)) begin
        search_reg <= reg_wr_data[18:0];
      end
      if (write_to(wr_acq, wr_offset, OFF_ACQ_CENTRE)) begin
        centre_reg <= reg_wr_data;
      end
      acq_capture_done_reg <= keep_flag(
          acq_capture_done_reg, acq_status_write, reg_wr_data[ACQ_CAPTURE_DONE], capture_done
      );
      acq_search_done_reg <= keep_flag(
          acq_search_done_reg, acq_status_write, reg_wr_data[ACQ_SEARCH_DONE], search_done
      );
      acq_refused_reg <= keep_flag(
          acq_refused_reg, acq_status_write, reg_wr_data[ACQ_REFUSED], cmd_refused
      );
      acq_capture_late_reg <= keep_flag(
          acq_capture_late_reg, acq_status_write, reg_wr_data[ACQ_CAPTURE_LATE], capture_late
      );
    end
  end

  always @(posedge clk) begin
    if (acq_go) begin
      acq_cmd_index_reg <= reg_wr_index;
    end
  end

  // read mux
  reg [31:0] acq_data;

  always @* begin
    acq_data = 32'd0;
    case (rd_offset)
      OFF_ACQ_STATUS: begin
        acq_data[ACQ_TWIDDLE_READY] = twiddle_ready;
        acq_data[ACQ_CAPTURE_BUSY] = capture_busy;
        acq_data[ACQ_SEARCH_BUSY] = search_busy;
        acq_data[ACQ_CAPTURE_DONE] = acq_capture_done_reg;
        acq_data[ACQ_SEARCH_DONE] = acq_search_done_reg;
        acq_data[ACQ_REFUSED] = acq_refused_reg;
        acq_data[ACQ_CAPTURE_LATE] = acq_capture_late_reg;
      end
      OFF_ACQ_CAPTURE_LO: acq_data = capture_index_reg[31:0];
      OFF_ACQ_CAPTURE_HI: acq_data = capture_index_reg[63:32];
      OFF_ACQ_CAPTURE_DWELLS: acq_data[DWELL_W-1:0] = capture_dwells_reg;
      OFF_ACQ_SEARCH: acq_data[18:0] = search_reg;
      OFF_ACQ_CENTRE: acq_data = centre_reg;
      OFF_ACQ_SPAN: acq_data[SPAN_W-1:0] = span_shadow_reg;
      OFF_ACQ_DWELLS: acq_data[DWELL_W-1:0] = dwells_shadow_reg;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (reg_rd_valid) begin
      reg_rd_hit  <= mapped(rd_tag, rd_offset);
      reg_rd_data <= rd_tag == TAG_ACQ ? acq_data : 32'd0;
    end
  end

  // outputs
  assign capture_start = capture_start_reg;
  assign capture_index = capture_index_reg;
  assign capture_dwells = capture_dwells_reg;
  assign search_start = search_start_reg;
  assign search_slot_a = search_reg[7:0];
  assign search_slot_b = search_reg[15:8];
  assign search_two_codes = search_reg[16];
  assign search_bpsk = search_reg[17];
  assign search_flip = search_reg[18];
  assign search_centre = centre_reg;
  assign acq_cmd_index = acq_cmd_index_reg;
  assign acq_half_span = span_act_reg;
  assign acq_dwells = dwells_act_reg;

endmodule
