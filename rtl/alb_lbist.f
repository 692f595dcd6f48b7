+incdir+rtl
rtl/alb_sync.v
rtl/alb_rst_sync.v
rtl/alb_ram.v
rtl/alb_tap.v
rtl/alb_xing.v
rtl/alb_prpg.v
rtl/alb_seq.v
rtl/alb_cmp_mask.v
rtl/alb_cmp_ckpt.v
rtl/alb_cmp.v
rtl/alb_diag_len.v
rtl/alb_diag_flush.v
rtl/alb_diag_status.v
rtl/alb_diag.v
rtl/alb_lbist.v
