+incdir+rtl/sched
rtl/sched/fl_sched.v
rtl/sched/fl_sched_serve.v
rtl/sched/fl_sched_cand.v
rtl/sched/fl_sched_queue.v
rtl/sched/fl_sched_bsum.v
rtl/sched/fl_sched_maint.v
rtl/sched/fl_sched_rcmd.v
rtl/sched/fl_sched_pick.v
rtl/sched/fl_sched_b2b.v
rtl/sched/fl_sched_colpick.v
rtl/sched/fl_sched_colq.v
rtl/sched/fl_sched_group.v
rtl/sched/fl_sched_rowpick.v
rtl/sched/fl_sched_hist.v
rtl/sched/fl_sched_oldest.v
