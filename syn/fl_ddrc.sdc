# Flint-DDRC timing constraints (ASAP7 library units: picoseconds), for the top level fl_ddrc and
# for a unit synthesized on its own (its core clock port is clk).
# Clocks from the statement of work: core and DFI clock 400 MHz, AXI port clocks 500 MHz, APB
# clock 100 MHz. The flow reads clk_period (the core clock) as the mapping target of ABC.
set clk_period  2500
set port_period 2000
set apb_period  10000
# External input and output delay: 20 % of the period of the clock the port belongs to.
set io_pct      0.2

set core_port [expr {[llength [get_ports -quiet core_clk]] ? "core_clk" : "clk"}]
create_clock -name core_clk -period $clk_period [get_ports $core_port]
if {[llength [get_ports -quiet apb_pclk]]} {
    create_clock -name apb_pclk -period $apb_period [get_ports apb_pclk]
}
# One clock per AXI port: s_axi_aclk[p] is clock s_axi_aclk<p> (s_axi_aclk0 in a port unit).
set port_clocks [dict create]
foreach p [get_ports -quiet s_axi_aclk*] {
    set idx 0
    regexp {\[([0-9]+)\]$} [get_name $p] -> idx
    create_clock -name s_axi_aclk$idx -period $port_period $p
    dict set port_clocks $idx s_axi_aclk$idx
}
set num_ports [dict size $port_clocks]

# Every crossing between these clocks goes through fl_sync_bit, fl_fifo_async (Gray pointers,
# one bit changes per write or read; the storage read by the other side is written a cycle
# before the pointer moves) or fl_cdc_handshake (data held stable while a toggle crosses).
# Such a path is not timed as synchronous: it is bounded by the faster of the two periods
# (launch to capture, clock latency ignored), which bounds the Gray pointer skew and keeps the
# held data settled before the toggle is seen. Hold is not checked across the domains.
set all_clks [list]
foreach c [get_clocks *] { lappend all_clks [get_name $c] }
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

# Every other port is timed against the clock of its interface, with the external delay above:
# - s_axi_*: each bus is flattened with port p at [p*W +: W], so bit i of a bus of NUM_PORTS*W
#   bits belongs to port i / W (s_axi_aresetn[p] too: synchronized in its own port domain);
# - s_apb_* and the APB reset (apb_presetn at the top, apb_rst in fl_regs): APB clock;
# - everything else (DFI, Q-channels, irq, core_rst_n): core clock. The Q-channel requests and
#   the resets are asynchronous and synchronized at the input; the delay still bounds the path
#   to the first synchronizer stage.
set bus_bits [dict create]
foreach p [concat [all_inputs -no_clocks] [all_outputs]] {
    regsub {\[[0-9]+\]$} [get_name $p] {} base
    dict incr bus_bits $base
}
proc fl_port_clock {name} {
    global bus_bits num_ports port_clocks port_period apb_period clk_period
    if {[string match s_axi_* $name]} {
        set idx 0
        regexp {\[([0-9]+)\]$} $name -> idx
        regsub {\[[0-9]+\]$} $name {} base
        set w [expr {[dict get $bus_bits $base] / $num_ports}]
        return [list [dict get $port_clocks [expr {$idx / $w}]] $port_period]
    }
    if {[string match s_apb_* $name] || $name == "apb_presetn" || $name == "apb_rst"} {
        return [list apb_pclk $apb_period]
    }
    return [list core_clk $clk_period]
}
foreach p [all_inputs -no_clocks] {
    lassign [fl_port_clock [get_name $p]] clk period
    set_input_delay [expr {$period * $io_pct}] -clock $clk $p
}
foreach p [all_outputs] {
    lassign [fl_port_clock [get_name $p]] clk period
    set_output_delay [expr {$period * $io_pct}] -clock $clk $p
}
