[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top kd_ctl_formal kd_pkg.sv kd_ctl_front.sv kd_ctl_back.sv kd_ctl_ppdu.sv kd_ctl_formal.sv
prep -top kd_ctl_formal

[files]
rtl/pkg/kd_pkg.sv
rtl/ctl/kd_ctl_front.sv
rtl/ctl/kd_ctl_back.sv
rtl/ctl/kd_ctl_ppdu.sv
dv/formal/ctl/kd_ctl_formal.sv
