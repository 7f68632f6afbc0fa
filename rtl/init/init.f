rtl/init/fl_init.v
