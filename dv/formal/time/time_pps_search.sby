# the catch-up search of a free-running series in dm_time_pps as built: the
# resumed edge is the first at or after H, a sum of shifted periods after the
# late edge, and starts 256 cycles after the start of the edge that began the
# search; skip reports leave only when closed and into an empty queue;
# unbounded by k-induction on a sample bus that starts at any position; yices
# also proves it, in about 700 s against 400 s for bitwuzla
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang dm_time_pps.v dm_time_pps_search_formal.sv --top dm_time_pps_search_formal
prep -top dm_time_pps_search_formal

[files]
rtl/dm_time_pps.v
dv/formal/time/dm_time_pps_search_formal.sv
