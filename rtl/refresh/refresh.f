rtl/refresh/fl_refresh.v
