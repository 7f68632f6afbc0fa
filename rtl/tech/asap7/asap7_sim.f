// Behavioural simulation models of the ASAP7 cells and macros used by asap7.f.
// RTL simulation only: never pass these to synthesis or gate-level simulation (the gate-level
// macro models are dv/gls/asap7_macros_gls.v, used by dv/gls/run_gls.py).
rtl/tech/asap7/sim/ICGx1_ASAP7_75t_R.v
rtl/tech/asap7/sim/fakeram7_128x64.v
rtl/tech/asap7/sim/fakeram7_2048x39.v
rtl/tech/asap7/sim/fakeram7_256x256.v
rtl/tech/asap7/sim/fakeram7_256x32.v
rtl/tech/asap7/sim/fakeram7_256x34.v
rtl/tech/asap7/sim/fakeram7_64x21.v
rtl/tech/asap7/sim/fakeram7_64x25.v
rtl/tech/asap7/sim/fakeram7_64x256.v
rtl/tech/asap7/sim/fakeram7_64x28.v
rtl/tech/asap7/sim/fakeregfile_128x64.v
rtl/tech/asap7/sim/fakeregfile_32x46.v
rtl/tech/asap7/sim/fakeregfile_64x64.v
