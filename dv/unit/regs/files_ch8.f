+define+MBF_NUM_CHANNELS=8
-f dv/unit/regs/files.f
