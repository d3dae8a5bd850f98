rtl/sync/kd_sync.sv
