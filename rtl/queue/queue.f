rtl/queue/fl_queue_hit.v
rtl/queue/fl_rdq.v
rtl/queue/fl_wrq.v
