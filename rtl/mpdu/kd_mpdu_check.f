rtl/mpdu/kd_mpdu_check.sv
rtl/mpdu/kd_mpdu_bind.sv
