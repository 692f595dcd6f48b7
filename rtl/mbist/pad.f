-f rtl/mbist/mbist.f
rtl/mbist/alb_mbist_pad.v
