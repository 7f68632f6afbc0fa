rtl/addr_map/fl_addr_map.v
