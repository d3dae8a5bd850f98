+define+KD_RAM_MACROS
-f dv/models/kd_macros.f
