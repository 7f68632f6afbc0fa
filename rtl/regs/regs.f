rtl/regs/fl_apb_cdc.v
rtl/regs/fl_regs_stat.v
rtl/regs/fl_regs_ecc_log.v
rtl/regs/fl_regs_map.v
rtl/regs/fl_regs_timing.v
rtl/regs/fl_regs_fsp.v
rtl/regs/fl_regs_bw.v
rtl/regs/fl_regs_ctrl.v
rtl/regs/fl_regs_irq.v
rtl/regs/fl_regs.v
