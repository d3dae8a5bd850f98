rtl/sync/kd_sync_check.sv
rtl/sync/kd_sync_bind.sv
