// Partly used lane build: 100 channels in 10 lanes, unused slots 100 to 105
-GNUM_CHANNELS=100
-GNUM_NEIGHBORS=8
-GLATENCY_DEPTH=256
