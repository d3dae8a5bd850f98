rtl/vit/kd_vit_check.sv
rtl/vit/kd_vit_bind.sv
