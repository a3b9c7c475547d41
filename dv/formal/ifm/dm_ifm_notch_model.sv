`include "dm_defs.vh"
`include "dm_ifm_defs.vh"

// port contract of a notch section for the dm_ifm proof: outputs change only
// at steps, two periods after their input, and a blanked sample leaves as
// zero; the filtered values and the detection are otherwise free
module dm_ifm_notch (
    input                                  clk,
    input                                  rst_n,
    input                                  clear,
    input        [                    2:0] slot,
    input                                  step,
    input                                  in_valid,
    input        [      `DM_IFM_SEC_W-1:0] in_i,
    input        [      `DM_IFM_SEC_W-1:0] in_q,
    input                                  in_blank,
    input        [`DM_IFM_NOTCH_CFG_W-1:0] cfg,
    input                                  restart,
    output logic                           out_valid,
    output logic [      `DM_IFM_SEC_W-1:0] out_i,
    output logic [      `DM_IFM_SEC_W-1:0] out_q,
    output logic                           out_blank,
    output logic                           detect,
    output logic [     `DM_IFM_FREQ_W-1:0] freq,
    output logic [    `DM_IFM_RATIO_W-1:0] ratio
);

  (* anyseq *) logic [`DM_IFM_SEC_W-1:0] any_i;
  (* anyseq *) logic [`DM_IFM_SEC_W-1:0] any_q;
  (* anyseq *) logic any_detect;
  (* anyseq *) logic [`DM_IFM_FREQ_W-1:0] any_freq;
  (* anyseq *) logic [`DM_IFM_RATIO_W-1:0] any_ratio;

  logic held_valid;
  logic held_blank;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held_valid <= 1'b0;
      held_blank <= 1'b0;
      out_valid <= 1'b0;
      out_blank <= 1'b0;
      out_i <= '0;
      out_q <= '0;
    end else if (step) begin
      held_valid <= in_valid;
      held_blank <= in_valid && in_blank;
      out_valid <= held_valid;
      out_blank <= held_blank;
      out_i <= held_blank ? '0 : any_i;
      out_q <= held_blank ? '0 : any_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      detect <= any_detect;
      freq   <= any_freq;
      ratio  <= any_ratio;
    end
  end

endmodule
