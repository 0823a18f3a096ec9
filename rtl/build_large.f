+define+SW_NUM_CHANNELS=32
-f rtl/sw_bdm.f
-GNumChannels=32
-GMaxDepth=8
