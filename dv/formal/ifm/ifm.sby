# dm_ifm with a line of 4 stages (latency 12 samples) and the notch sections
# replaced by a model of their port contract, unbounded; latency proves one
# bus sample per input sample at the fixed latency by k-induction, blanked
# that a blanked sample leaves as zero by abc pdr
[tasks]
latency
blanked

[options]
mode prove
latency: depth 20

[engines]
latency: smtbmc yices
blanked: abc pdr

[script]
latency: read_slang -I . dm_ifm_line.v dm_ifm_blank.v dm_ifm_gain.v dm_ifm_evt.v dm_ifm_rec.v dm_ifm_cfg.v dm_ifm_notch_model.sv dm_ifm.v dm_ifm_formal.sv --top dm_ifm_formal
blanked: read_slang -I . -D IFM_BLANKED dm_ifm_line.v dm_ifm_blank.v dm_ifm_gain.v dm_ifm_evt.v dm_ifm_rec.v dm_ifm_cfg.v dm_ifm_notch_model.sv dm_ifm.v dm_ifm_formal.sv --top dm_ifm_formal
prep -top dm_ifm_formal

[files]
rtl/dm_defs.vh
rtl/dm_ifm_defs.vh
rtl/dm_ifm_line.v
rtl/dm_ifm_blank.v
rtl/dm_ifm_gain.v
rtl/dm_ifm_evt.v
rtl/dm_ifm_rec.v
rtl/dm_ifm_cfg.v
rtl/dm_ifm.v
dv/formal/ifm/dm_ifm_notch_model.sv
dv/formal/ifm/dm_ifm_formal.sv
