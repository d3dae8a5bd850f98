rtl/sync/kd_sync_cfo.sv
rtl/sync/kd_sync_burst.sv
rtl/sync/kd_sync.sv
