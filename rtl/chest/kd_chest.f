rtl/chest/kd_chest_ltf.sv
rtl/chest/kd_chest_front.sv
rtl/chest/kd_chest_weights.sv
rtl/chest/kd_chest.sv
