rtl/chest/kd_chest_check.sv
rtl/chest/kd_chest_bind.sv
