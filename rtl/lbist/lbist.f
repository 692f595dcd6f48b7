+incdir+rtl/lbist
-f rtl/common/common.f
rtl/lbist/alb_prpg.v
rtl/lbist/alb_seq.v
rtl/lbist/alb_cmp_mask.v
rtl/lbist/alb_cmp_ckpt.v
rtl/lbist/alb_cmp.v
rtl/lbist/alb_diag_len.v
rtl/lbist/alb_diag_flush.v
rtl/lbist/alb_diag_status.v
rtl/lbist/alb_diag.v
rtl/lbist/alb_lbist_regmap.v
rtl/lbist/alb_lbist.v
