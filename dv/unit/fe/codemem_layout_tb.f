+define+TB_ENGINES=1
-f dv/unit/fe/codemem_tb.f
