rtl/mpdu/kd_mpdu.sv
