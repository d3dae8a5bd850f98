rtl/ctl/kd_ctl_check.sv
rtl/ctl/kd_ctl_bind.sv
