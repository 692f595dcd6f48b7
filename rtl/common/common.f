+incdir+rtl/common
rtl/common/alb_sync.v
rtl/common/alb_rst_sync.v
rtl/common/alb_ram.v
rtl/common/alb_tap.v
rtl/common/alb_xing.v
