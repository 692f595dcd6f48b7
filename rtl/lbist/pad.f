-f rtl/lbist/lbist.f
rtl/lbist/alb_lbist_pad.v
