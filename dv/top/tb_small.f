+define+BT_TB_SETS_PER_BANK=16
-f dv/top/tb.f
