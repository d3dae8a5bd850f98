rtl/mpdu/kd_mpdu_pkg.sv
rtl/mpdu/kd_mpdu_queue.sv
rtl/mpdu/kd_mpdu_bits.sv
rtl/mpdu/kd_mpdu_align.sv
rtl/mpdu/kd_mpdu_deagg.sv
rtl/mpdu/kd_mpdu_buffer.sv
rtl/mpdu/kd_mpdu.sv
