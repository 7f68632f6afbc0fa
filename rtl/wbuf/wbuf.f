rtl/wbuf/fl_wbuf_mux.v
rtl/wbuf/fl_wbuf_popcnt.v
rtl/wbuf/fl_wbuf_pool.v
rtl/wbuf/fl_wbuf_data.v
rtl/wbuf/fl_wbuf_ctrl.v
rtl/wbuf/fl_wbuf.v
