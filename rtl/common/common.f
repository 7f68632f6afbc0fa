// Generic common cells (technology-independent), paths relative to the repo root.
// For ASAP7 builds use rtl/tech/asap7/asap7.f instead of this list.
rtl/common/fl_sync_bit.v
rtl/common/fl_sync_pulse.v
rtl/common/fl_rst_sync.v
rtl/common/fl_cdc_handshake.v
rtl/common/fl_fifo_async.v
rtl/common/fl_fifo_sync.v
rtl/common/fl_skid.v
rtl/common/fl_clk_gate.v
rtl/common/fl_ram_sp.v
rtl/common/fl_ram_1r1w.v
rtl/common/fl_prefix_or.v
rtl/common/fl_onehot_enc.v
rtl/common/fl_arb_prio.v
rtl/common/fl_arb_rr.v
rtl/common/fl_lzc.v
rtl/common/fl_age_matrix.v
rtl/common/fl_credit.v
