-f rtl/alb_lbist.f
rtl/alb_lbist_mcu.v
