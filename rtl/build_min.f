// Reduced build
-GNUM_CHANNELS=32
-GNUM_NEIGHBORS=4
-GLATENCY_DEPTH=128
