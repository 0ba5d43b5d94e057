+define+SID_GATE_LEVEL
-f dv/top/tb_top.f
