rtl/demap/kd_demap.sv
