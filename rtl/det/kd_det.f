rtl/det/kd_det.sv
