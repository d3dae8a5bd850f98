rtl/ctl/kd_ctl.sv
