# Flint-DDRC timing constraints (ASAP7 library units: picoseconds).
# Core and DFI clock 400 MHz, port clocks 500 MHz, APB clock 100 MHz.
set core_period 2500
set port_period 2000
set apb_period  10000
set io_pct      0.2

create_clock -name core_clk -period $core_period [get_ports core_clk]
create_clock -name apb_pclk -period $apb_period [get_ports apb_pclk]
set port_clocks {}
foreach p [get_ports -quiet s_axi_aclk*] {
    set n [get_name $p]
    regsub -all {[\[\]]} $n {} cn
    create_clock -name $cn -period $port_period $p
    lappend port_clocks $cn
}

# Every crossing between these clocks goes through fl_sync_bit, fl_fifo_async (Gray pointers,
# one bit changes per write or read; the storage read by the other side is written a cycle
# before the pointer moves) or fl_cdc_handshake (data held stable while a toggle crosses).
# Such a path is not timed as synchronous: it is bounded by the faster of the two periods
# (launch to capture, clock latency ignored), which bounds the Gray pointer skew and keeps the
# held data settled before the toggle is seen. Hold is not checked across the domains.
set all_clks [concat [list core_clk apb_pclk] $port_clocks]
foreach a $all_clks {
    foreach b $all_clks {
        if {$a == $b} { continue }
        set pa [get_property [get_clocks $a] period]
        set pb [get_property [get_clocks $b] period]
        set bound [expr {$pa < $pb ? $pa : $pb}]
        set_max_delay $bound -from [get_clocks $a] -to [get_clocks $b] -ignore_clock_latency
        set_false_path -hold -from [get_clocks $a] -to [get_clocks $b]
    }
}

# Inputs and outputs: 20 % of the period of the clock the port belongs to.
set core_in  [list]
set core_out [list]
foreach p [all_inputs -no_clocks] {
    set n [get_name $p]
    if {[string match s_axi_* $n] || [string match s_apb_* $n] || $n == "apb_presetn"} {
        continue
    }
    lappend core_in $p
}
set_input_delay  [expr $core_period * $io_pct] -clock core_clk $core_in
foreach p [all_outputs] {
    set n [get_name $p]
    if {[string match s_axi_* $n] || [string match s_apb_* $n]} { continue }
    lappend core_out $p
}
set_output_delay [expr $core_period * $io_pct] -clock core_clk $core_out
set_input_delay  [expr $apb_period * $io_pct] -clock apb_pclk [get_ports {s_apb_* apb_presetn}]
set_output_delay [expr $apb_period * $io_pct] -clock apb_pclk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]
# The AXI ports of all instances share one bus per signal (flattened); they are constrained
# against the first port clock, which has the same period as every port clock.
if {[llength $port_clocks] > 0} {
    set pc [lindex $port_clocks 0]
    set_input_delay  [expr $port_period * $io_pct] -clock $pc [get_ports {s_axi_a* s_axi_w* s_axi_bready s_axi_rready}]
    set_output_delay [expr $port_period * $io_pct] -clock $pc [get_ports {s_axi_awready s_axi_wready s_axi_b* s_axi_arready s_axi_r*}]
}
