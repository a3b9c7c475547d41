-GENGINES=1
-f dv/unit/bj/bj_tb.f
