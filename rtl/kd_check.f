-f rtl/common/kd_common_check.f
-f rtl/ctl/kd_ctl_check.f
-f rtl/agc/kd_agc_check.f
-f rtl/ring/kd_ring_check.f
-f rtl/det/kd_det_check.f
-f rtl/sync/kd_sync_check.f
-f rtl/fft/kd_fft_check.f
-f rtl/chest/kd_chest_check.f
-f rtl/eq/kd_eq_check.f
-f rtl/demap/kd_demap_check.f
-f rtl/dint/kd_dint_check.f
-f rtl/vit/kd_vit_check.f
-f rtl/sig/kd_sig_check.f
-f rtl/mpdu/kd_mpdu_check.f
-f rtl/ldpc/kd_ldpc_check.f
