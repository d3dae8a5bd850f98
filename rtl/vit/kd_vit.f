rtl/vit/kd_vit_radix4.sv
rtl/vit/kd_vit_best.sv
rtl/vit/kd_vit_acs.sv
rtl/vit/kd_vit_traceback.sv
rtl/vit/kd_vit.sv
