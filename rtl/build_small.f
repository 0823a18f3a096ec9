-f rtl/sw_bdm.f
-GNumChannels=8
-GMaxDepth=4
