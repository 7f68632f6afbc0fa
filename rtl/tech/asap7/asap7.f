// Common cells for ASAP7, paths relative to the repo root. Use instead of
// rtl/common/common.f: fl_clk_gate, fl_ram_sp and fl_ram_1r1w come from
// rtl/tech/asap7; the other cells are the generic ones.
// Library cell used: ICGx1_ASAP7_75t_R (standard-cell library).
// Macros that fl_ram_sp may instantiate (LEF and Liberty in the platform):
//   fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64
//   fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39
// Macros that fl_ram_1r1w may instantiate:
//   fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
// For RTL simulation add rtl/tech/asap7/asap7_sim.f (behavioural macro models).
// fl_ram_tiling.vh (the wrappers' tiling and area choice) is included from here.
+incdir+rtl/tech/asap7
rtl/common/fl_sync_bit.v
rtl/common/fl_sync_pulse.v
rtl/common/fl_rst_sync.v
rtl/common/fl_cdc_handshake.v
rtl/common/fl_fifo_async.v
rtl/common/fl_fifo_sync.v
rtl/common/fl_skid.v
rtl/tech/asap7/fl_clk_gate.v
rtl/tech/asap7/fl_ram_sp.v
rtl/tech/asap7/fl_ram_sp_macro.v
rtl/tech/asap7/fl_ram_1r1w.v
rtl/tech/asap7/fl_ram_1r1w_macro.v
rtl/common/fl_prefix_or.v
rtl/common/fl_onehot_enc.v
rtl/common/fl_arb_prio.v
rtl/common/fl_arb_rr.v
rtl/common/fl_lzc.v
rtl/common/fl_age_matrix.v
rtl/common/fl_credit.v
