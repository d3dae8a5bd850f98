# Layout blocks, written by syn/gen_blocks.py
PNR_BLOCKS := kd_ctl_ap_pnr \
	kd_ctl_sta_pnr \
	kd_agc_ap_pnr \
	kd_agc_sta_pnr \
	kd_ring_ap_pnr \
	kd_ring_sta_pnr \
	kd_det_ap_pnr \
	kd_det_sta_pnr \
	kd_sync_ap_pnr \
	kd_sync_sta_pnr \
	kd_fft_frame_ap_pnr \
	kd_fft_frame_sta_pnr \
	kd_fft_first_stages_ap_pnr \
	kd_fft_first_stages_sta_pnr \
	kd_fft_middle_stages_ap_pnr \
	kd_fft_middle_stages_sta_pnr \
	kd_fft_last_stages_ap_pnr \
	kd_fft_last_stages_sta_pnr \
	kd_chest_front_ap_pnr \
	kd_chest_front_sta_pnr \
	kd_chest_weights_ap_pnr \
	kd_chest_weights_sta_pnr \
	kd_eq_ap_pnr \
	kd_eq_sta_pnr \
	kd_demap_pnr \
	kd_dint_ap_pnr \
	kd_dint_sta_pnr \
	kd_vit_ap_pnr \
	kd_vit_sta_pnr \
	kd_sig_ap_pnr \
	kd_sig_sta_pnr \
	kd_mpdu_pnr
