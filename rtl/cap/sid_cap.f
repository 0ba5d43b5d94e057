rtl/cap/sid_cap.sv
