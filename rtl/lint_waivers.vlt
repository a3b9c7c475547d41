`verilator_config
lint_off -rule UNUSEDSIGNAL -file "*rtl/dm_top.v" -match "*'ch_bj_enable'*"  // the bump-jump unit that reads it is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/dm_top.v" -match "*'pps_*'*"  // the PPS unit that reads these is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/dm_top.v" -match "*'time_mark_sync'*"  // the time-mark capture that reads it is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/dm_top.v" -match "*'ch_coh_len'*"  // the secondary-code sync unit that reads it is not built yet
