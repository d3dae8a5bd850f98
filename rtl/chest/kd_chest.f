rtl/chest/kd_chest.sv
