# Flow settings of single layout blocks

# Pins on every track, for blocks with more pins than every second track of the edge holds
PINS_ON_EVERY_TRACK = PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'

# Repeat the hold repair past its buffer limit, for registers and macros fed straight from ports
HOLD_IN_ROUNDS = POST_CTS_TCL=$(CURDIR)/syn/hold_repair_rounds.tcl

# Give the output buffer's eight register files a core tall enough for the edge columns
BLOCK_SETTINGS_kd_mpdu_pnr = CORE_UTILIZATION=22 CORE_ASPECT_RATIO=2

# Give the access point's equalizer buffer, four register files and a few hundred cells, the same
# room, because its core at the default size is too small for the edge columns
BLOCK_SETTINGS_kd_eq_buffer_ap_pnr = CORE_UTILIZATION=22 CORE_ASPECT_RATIO=2

# Lengthen the edges of the LDPC blocks with thousands of port bits
BLOCK_SETTINGS_kd_ldpc_read_ap_pnr = $(PINS_ON_EVERY_TRACK)
BLOCK_SETTINGS_kd_ldpc_read_sta_pnr = $(PINS_ON_EVERY_TRACK)
BLOCK_SETTINGS_kd_ldpc_line_select_ap_pnr = CORE_UTILIZATION=1 $(PINS_ON_EVERY_TRACK)
BLOCK_SETTINGS_kd_ldpc_line_select_sta_pnr = CORE_UTILIZATION=1 $(PINS_ON_EVERY_TRACK)
BLOCK_SETTINGS_kd_ldpc_slot_ap_pnr = CORE_UTILIZATION=8 $(PINS_ON_EVERY_TRACK)
BLOCK_SETTINGS_kd_ldpc_slot_sta_pnr = CORE_UTILIZATION=8 $(PINS_ON_EVERY_TRACK)
BLOCK_SETTINGS_kd_ldpc_write_ap_pnr = CORE_UTILIZATION=8 $(PINS_ON_EVERY_TRACK) $(HOLD_IN_ROUNDS)
BLOCK_SETTINGS_kd_ldpc_write_sta_pnr = CORE_UTILIZATION=8 $(PINS_ON_EVERY_TRACK) $(HOLD_IN_ROUNDS)

# Stack the 69 register files of the message store in the two edge columns of a tall core
BLOCK_SETTINGS_kd_ldpc_messages_ap_pnr = CORE_UTILIZATION=8 CORE_ASPECT_RATIO=7 \
	$(PINS_ON_EVERY_TRACK) $(HOLD_IN_ROUNDS)
BLOCK_SETTINGS_kd_ldpc_messages_sta_pnr = CORE_UTILIZATION=8 CORE_ASPECT_RATIO=7 \
	$(PINS_ON_EVERY_TRACK) $(HOLD_IN_ROUNDS)
