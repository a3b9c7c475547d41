+define+TB_ENGINES=1
-f dv/unit/fe/time_tb.f
