-f rtl/alb_lbist.f
rtl/alb_lbist_pad.v
