// Flint-DDRC units and top level without the common cells, paths relative to the repository
// root. Pair it with one common-cell list: rtl/common/common.f (generic, simulation and lint)
// or rtl/tech/asap7/asap7.f (ASAP7 clock gate and RAM macros), and one configuration list
// from rtl/cfg/ (parameters). rtl/fl_ddrc.f is the generic pairing.
+incdir+rtl/include
+incdir+rtl/top
+incdir+rtl/sched
-f rtl/axi_port/axi_port.f
-f rtl/arb/arb.f
-f rtl/addr_map/addr_map.f
-f rtl/wbuf/wbuf.f
-f rtl/queue/queue.f
-f rtl/sched/sched.f
-f rtl/bank/bank.f
-f rtl/refresh/refresh.f
-f rtl/init/init.f
-f rtl/dfi/dfi.f
-f rtl/ecc/ecc.f
-f rtl/power/power.f
-f rtl/regs/regs.f
-f rtl/top/top.f
