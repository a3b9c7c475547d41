`include "dm_ifm_defs.vh"

module dm_ifm_cfg #(
    parameter LINE_STAGES = 1024
) (
    input                                clk,
    input                                rst_n,
    input                                realign,
    input                                run,
    input                                step,
    input                                idle,
    input      [                    2:0] slot,
    input      [                   63:0] sample_index,
    input      [      `DM_IFM_CFG_W-1:0] cfg_pending,
    input                                cfg_pending_valid,
    output reg                           cfg_taken,
    input      [                   63:0] epoch_index,
    input                                epoch_armed,
    output reg                           in_flight,
    output reg [      `DM_IFM_CFG_W-1:0] cfg_in,
    output reg [                    9:0] blank_pre,
    output reg [                    9:0] blank_post,
    output reg [`DM_IFM_NOTCH_CFG_W-1:0] notch_cfg,
    output reg [`DM_IFM_NOTCH_CFG_W-1:0] notch_cfg2,
    output reg [                    1:0] notch_mode,
    output reg [                    1:0] gain_mode,
    output reg [                   11:0] gain_manual,
    output reg [                    5:0] gain_threshold,
    output reg [                    4:0] gain_window,
    output reg [                   21:0] gain_target,
    output reg [                   21:0] gain_hyst,
    output reg                           record,
    output reg                           events
);

  localparam CFG_W = `DM_IFM_CFG_W;
  localparam POS_W = 11;
  localparam [POS_W-1:0] POS_BLANK = LINE_STAGES;
  localparam [POS_W-1:0] POS_SECTIONS = LINE_STAGES + 1;
  localparam [POS_W-1:0] POS_SECTION2 = LINE_STAGES + 3;
  localparam [POS_W-1:0] POS_SELECT = LINE_STAGES + 5;
  localparam [POS_W-1:0] POS_GAIN = LINE_STAGES + 6;
  localparam [POS_W-1:0] POS_BUS = LINE_STAGES + 7;
  localparam [CFG_W-1:0] CFG_RESET = `DM_IFM_CFG_RESET;

  reg [POS_W-1:0] flight_pos_reg;

  // epoch compare
  reg [31:0] next_low_reg;
  reg next_carry_reg;
  reg [31:0] next_high_reg;
  reg epoch_match_reg;

  wire take = step && cfg_pending_valid && !cfg_taken && !in_flight &&
      (!epoch_armed || epoch_match_reg);
  wire take_idle = idle && cfg_pending_valid && !cfg_taken;

  // epoch compare on the next input sample
  always @(posedge clk) begin
    if (run && slot == 3'd1) begin
      {next_carry_reg, next_low_reg} <= {1'b0, sample_index[31:0]} + 33'd1;
    end
    if (run && slot == 3'd2) begin
      next_high_reg <= sample_index[63:32] + {31'd0, next_carry_reg};
    end
    if (run && slot == 3'd6) begin
      epoch_match_reg <= ({next_high_reg, next_low_reg} == epoch_index);
    end
  end

  // settings apply
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_in <= CFG_RESET;
      in_flight <= 1'b0;
      flight_pos_reg <= {POS_W{1'b0}};
      cfg_taken <= 1'b0;
    end else begin
      cfg_taken <= take || take_idle;
      if (take || take_idle) begin
        cfg_in <= cfg_pending;
      end
      if (realign || take_idle) begin
        in_flight <= 1'b0;
      end else if (take) begin
        in_flight <= 1'b1;
        flight_pos_reg <= {POS_W{1'b0}};
      end else if (step && in_flight) begin
        flight_pos_reg <= flight_pos_reg + 1'b1;
        if (flight_pos_reg == POS_BUS) begin
          in_flight <= 1'b0;
        end
      end
    end
  end

  // a realign completes the set in flight, or the set taken at the same step
  wire load_all = realign || take_idle;
  // the input stage reads its own fields from cfg_in
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] cfg_source = (take || take_idle) ? cfg_pending : cfg_in;
  /* verilator lint_on UNUSEDSIGNAL */
  wire load_blank = load_all || (step && in_flight && flight_pos_reg == POS_BLANK);
  wire load_sections = load_all || (step && in_flight && flight_pos_reg == POS_SECTIONS);
  wire load_section2 = load_all || (step && in_flight && flight_pos_reg == POS_SECTION2);
  wire load_select = load_all || (step && in_flight && flight_pos_reg == POS_SELECT);
  wire load_gain = load_all || (step && in_flight && flight_pos_reg == POS_GAIN);
  wire load_bus = load_all || (step && in_flight && flight_pos_reg == POS_BUS);

  always @(posedge clk) begin
    if (!rst_n) begin
      blank_pre <= CFG_RESET[`DM_IFM_CFG_PRE];
      blank_post <= CFG_RESET[`DM_IFM_CFG_POST];
      notch_cfg <= CFG_RESET[`DM_IFM_CFG_NOTCH];
      notch_cfg2 <= CFG_RESET[`DM_IFM_CFG_NOTCH];
      notch_mode <= CFG_RESET[`DM_IFM_CFG_NOTCH_MODE];
      gain_mode <= CFG_RESET[`DM_IFM_CFG_GAIN_MODE];
      gain_manual <= CFG_RESET[`DM_IFM_CFG_GAIN_MANUAL];
      gain_threshold <= CFG_RESET[`DM_IFM_CFG_GAIN_THRESHOLD];
      gain_window <= CFG_RESET[`DM_IFM_CFG_GAIN_WINDOW];
      gain_target <= CFG_RESET[`DM_IFM_CFG_GAIN_TARGET];
      gain_hyst <= CFG_RESET[`DM_IFM_CFG_GAIN_HYST];
      record <= CFG_RESET[`DM_IFM_CFG_RECORD];
      events <= CFG_RESET[`DM_IFM_CFG_EVENTS];
    end else begin
      if (load_blank) begin
        blank_pre  <= cfg_source[`DM_IFM_CFG_PRE];
        blank_post <= cfg_source[`DM_IFM_CFG_POST];
      end
      if (load_sections) begin
        notch_cfg <= cfg_source[`DM_IFM_CFG_NOTCH];
      end
      if (load_section2) begin
        notch_cfg2 <= cfg_source[`DM_IFM_CFG_NOTCH];
      end
      if (load_select) begin
        notch_mode <= cfg_source[`DM_IFM_CFG_NOTCH_MODE];
      end
      if (load_gain) begin
        gain_mode <= cfg_source[`DM_IFM_CFG_GAIN_MODE];
        gain_manual <= cfg_source[`DM_IFM_CFG_GAIN_MANUAL];
        gain_threshold <= cfg_source[`DM_IFM_CFG_GAIN_THRESHOLD];
        gain_window <= cfg_source[`DM_IFM_CFG_GAIN_WINDOW];
        gain_target <= cfg_source[`DM_IFM_CFG_GAIN_TARGET];
        gain_hyst <= cfg_source[`DM_IFM_CFG_GAIN_HYST];
      end
      if (load_bus) begin
        record <= cfg_source[`DM_IFM_CFG_RECORD];
        events <= cfg_source[`DM_IFM_CFG_EVENTS];
      end
    end
  end

endmodule
