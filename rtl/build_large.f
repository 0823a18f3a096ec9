-f rtl/sw_bdm.f
-GNumChannels=32
-GMaxDepth=8
