rtl/det/kd_det_check.sv
rtl/det/kd_det_bind.sv
