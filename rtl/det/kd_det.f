rtl/det/kd_det_gain.sv
rtl/det/kd_det_rise.sv
rtl/det/kd_det_sums.sv
rtl/det/kd_det_peak.sv
rtl/det/kd_det.sv
