rtl/demap/kd_demap_check.sv
rtl/demap/kd_demap_bind.sv
