-GFFT_POINTS=4096
-GDWELLS=1
-f dv/unit/acq/acq_tb.f
