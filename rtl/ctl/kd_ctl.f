rtl/ctl/kd_ctl_timebase.sv
rtl/ctl/kd_ctl_front.sv
rtl/ctl/kd_ctl_back.sv
rtl/ctl/kd_ctl_ppdu.sv
rtl/ctl/kd_ctl_counters.sv
rtl/ctl/kd_ctl_tables.sv
rtl/ctl/kd_ctl_regs.sv
rtl/ctl/kd_ctl.sv
