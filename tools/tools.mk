# Vendor tool commands used by the top-level Makefile

SYNTH_LINT = gatesyn lint --rules chip --no-latches
SIM4 = poppy sim
