rtl/vit/kd_vit.sv
