-f rtl/common/common.f
+incdir+rtl/mbist
rtl/mbist/alb_mbist_algo.v
rtl/mbist/alb_mbist_seq.v
rtl/mbist/alb_mbist_collar.v
rtl/mbist/alb_mbist_diag_status.v
rtl/mbist/alb_mbist_diag_log.v
rtl/mbist/alb_mbist_diag_repair.v
rtl/mbist/alb_mbist_diag.v
rtl/mbist/alb_mbist_regmap.v
rtl/mbist/alb_mbist.v
