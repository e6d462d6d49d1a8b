+define+LRB_ROIB_R
-f rtl/lrb_d.f
