+define+SW_NUM_CHANNELS=8
-f rtl/sw_bdm.f
-GNumChannels=8
-GMaxDepth=4
