# Flint-DDRC timing constraints (ASAP7 library units: picoseconds), for the top level fl_ddrc and
# for a unit synthesized on its own (its core clock port is clk).
# Clocks from the statement of work: core and DFI clock 400 MHz, AXI port clocks 500 MHz, APB
# clock 100 MHz. The flow reads clk_period (the core clock) as the mapping target of ABC.
set clk_period  2500
set port_period 2000
set apb_period  10000
# Top level (fl_ddrc): the latest external input and output delay (-max) of every chip port is
# 20 % of the period of the clock the port belongs to (the statement of work gives no interface
# budget; 20 % is the share left to the SoC's own flops and wires on each side).
set io_pct      0.2
# A unit run alone (make pnr: FL_UNIT_BUDGETS names its budget file) takes its port delays
# from that file instead: see the unit budget section at the end.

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

# Every other port is timed against the clock of its interface (fl_port_clock), at the top
# level with the external delay above, in a unit with its budget:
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

# ---------------------------------------------------------------- chip ports (top level)
# The reference constraint set of the block's pins, per interface (fl_port_interface). Times
# are against the edge of the port's clock at the block's clock pin (ps), for every corner.
#   in_min   earliest change of an input after the edge: 0. Any SoC flop clocked no earlier
#            than the block's clock pin meets it without a hold budget of its own; the block
#            takes its own clock insertion delay as its hold requirement (hold buffers).
#   out_min  the SoC's capture hold requirement as a -min output delay: -200, an output holds
#            for 200 ps after the edge. The SoC's capturing flop is clocked up to 150 ps after
#            the edge (its tree balanced with the block's own insertion delay, 140-160 ps
#            measured after clock tree synthesis on units of this design), plus 50 ps for its
#            hold time and the skew between the two trees.
#   cell     the cell that drives every input of the interface (output pin Y), an ASAP7 RVT
#            buffer: the SoC's flop or repeater at the block's edge.
#   load     the capacitance on every output (library unit fF): a few input pins of the SoC's
#            flops or buffers (fl_pin_cap, about a D or buffer input pin of the library) and
#            the wire to them (fl_wire_cap, the platform's signal wire capacitance per um).
set fl_pin_cap  0.6
set fl_wire_cap 0.17
# AXI ports, each against its own port clock: the SoC's interconnect, four pins at 100 um.
set fl_if(axi)  [list 0 -200 BUFx2_ASAP7_75t_R [expr {4 * $fl_pin_cap + 100 * $fl_wire_cap}]]
# APB: the SoC's peripheral bus, four pins at 100 um.
set fl_if(apb)  [list 0 -200 BUFx2_ASAP7_75t_R [expr {4 * $fl_pin_cap + 100 * $fl_wire_cap}]]
# DFI, against the core clock: the PHY abuts the block's DFI edge, two pins at 50 um.
set fl_if(dfi)  [list 0 -200 BUFx2_ASAP7_75t_R [expr {2 * $fl_pin_cap + 50 * $fl_wire_cap}]]
# Q-channels and irq, against the core clock: the SoC's power and interrupt controllers
# (synchronizing inputs on their side), four pins at 100 um.
set fl_if(qch)  [list 0 -200 BUFx2_ASAP7_75t_R [expr {4 * $fl_pin_cap + 100 * $fl_wire_cap}]]
# Resets (core_rst_n, apb_presetn, s_axi_aresetn, each against the clock of its domain) and
# test_en: inputs only (the load is not used), driven from the SoC's reset tree by a larger
# buffer.
set fl_if(rst)  [list 0 -200 BUFx4_ASAP7_75t_R [expr {4 * $fl_pin_cap + 100 * $fl_wire_cap}]]

# The interface of a chip port (by the name of the port or its bus); a port of none is an error.
proc fl_port_interface {name} {
    regsub {\[[0-9]+\]$} $name {} base
    if {$base in {core_rst_n apb_presetn s_axi_aresetn test_en}} { return rst }
    if {[string match s_axi_* $base]} { return axi }
    if {[string match s_apb_* $base]} { return apb }
    if {[string match dfi_* $base]} { return dfi }
    if {[regexp {^(s_)?q(req_n|accept_n|deny|active)$} $base] || $base == "irq"} { return qch }
    error "fl_port_interface: chip port $base belongs to no interface"
}
proc fl_top_port_delays {} {
    global io_pct fl_if
    foreach p [all_inputs -no_clocks] {
        set name [get_name $p]
        lassign [fl_port_clock $name] clk period
        lassign $fl_if([fl_port_interface $name]) in_min out_min cell load
        set_input_delay -max [expr {$period * $io_pct}] -clock $clk $p
        set_input_delay -min $in_min -clock $clk $p
        set_driving_cell -lib_cell $cell -pin Y $p
    }
    foreach p [all_outputs] {
        set name [get_name $p]
        lassign [fl_port_clock $name] clk period
        lassign $fl_if([fl_port_interface $name]) in_min out_min cell load
        set_output_delay -max [expr {$period * $io_pct}] -clock $clk $p
        set_output_delay -min $out_min -clock $clk $p
        set_load $load $p
    }
}

# ---------------------------------------------------------------- unit budgets (make pnr)
# A unit placed alone sees at each port the share of the cycle its neighbours at the top level
# use. The unit's budget file (syn/budgets/<config>/<unit>.txt, generated by
# syn/unit_budgets.py from the flattened top level) gives one line per port:
#     in|out  PORT  BUDGET_PS  LEVELS  REASON
# for an input the time from the launching clock edge to the port (the driving neighbour's
# share), for an output the time from the port to the capturing edge (the receiving neighbour's
# share), both against the clock of the port's interface (fl_port_clock). The generator
# (constants BUDGET_REG, BUDGET_WIRE, PS_PER_LEVEL, CAP_PCT there) builds each budget from the
# logic levels it counts on the top level's side of the port:
#   250 ps at zero levels: a registered unit boundary. Clock-to-Q of the neighbour's flop
#       (about 60 ps at the slow corner) plus the wire and repeaters between two units
#       (190 ps), or setup plus that wire;
#   30 ps for each generic gate level of the neighbour's side (inverters free), calibrated on
#       the placed fl_sched (doc/signoff.rst); a port fed from or feeding a chip port starts
#       from that chip port's 20 % budget plus the wire instead;
#   capped at 60 % of the period: the generator lists each capped port and every boundary
#       whose two sides together exceed the period (a design problem the cap does not hide).
# The neighbour's flops are clocked through its own branch of the clock tree, which a unit run
# does not see: its insertion delay (fl_nb_latency, 150 ps; 140-160 ps measured after clock
# tree synthesis on units of this design) is added to every input delay (the neighbour
# launches that late) and taken from every output delay (the neighbour captures that late).
# For hold, an input changes no earlier than the neighbour's insertion delay (clock-to-Q taken
# as 0) and an output holds until the neighbour's insertion delay (hold time taken as 0).
# A chip-facing port (a line "chip in|out PORT CHIP_PORT...": the chip ports with a
# combinational path from or to it through the top level) keeps its budget for setup and takes
# the chip interfaces' figures (fl_if) for the rest: the smallest in_min or out_min of those
# interfaces as its -min delay (against the unit's clock pin, which stands for the block's;
# the top level's logic and wire to the chip pin are not counted, which only adds margin), the
# driving cell of the first of them on an input and the largest load on an output.
set fl_nb_latency 150
proc fl_unit_chip_port {port dir chip_ports} {
    global fl_if
    set ports [get_ports $port]
    set in_min {}
    set out_min {}
    set cell {}
    set load {}
    foreach c $chip_ports {
        lassign $fl_if([fl_port_interface $c]) i o dc l
        if {$in_min == {} || $i < $in_min} { set in_min $i }
        if {$out_min == {} || $o < $out_min} { set out_min $o }
        if {$cell == {}} { set cell $dc }
        if {$load == {} || $l > $load} { set load $l }
    }
    set clk [lindex [fl_port_clock $port] 0]
    if {$dir == "in"} {
        set_input_delay -min $in_min -clock $clk $ports
        set_driving_cell -lib_cell $cell -pin Y $ports
    } else {
        set_output_delay -min $out_min -clock $clk $ports
        set_load $load $ports
    }
}
proc fl_unit_port_delays {file} {
    global fl_nb_latency
    set fh [open $file r]
    set seen [dict create]
    set chip [list]
    while {[gets $fh line] >= 0} {
        if {[regexp {^\s*(#|$)} $line]} { continue }
        if {[lindex $line 0] == "chip"} {
            lappend chip [lrange $line 1 end]
            continue
        }
        lassign $line dir port budget
        set ports [get_ports -quiet $port]
        if {![llength $ports]} { error "unit budget: no port $port" }
        set clk [lindex [fl_port_clock $port] 0]
        if {$dir == "in"} {
            set_input_delay -max [expr {$budget + $fl_nb_latency}] -clock $clk $ports
            set_input_delay -min $fl_nb_latency -clock $clk $ports
        } elseif {$dir == "out"} {
            set_output_delay -max [expr {$budget - $fl_nb_latency}] -clock $clk $ports
            set_output_delay -min [expr {-$fl_nb_latency}] -clock $clk $ports
        } else {
            error "unit budget: bad line '$line'"
        }
        dict set seen $port 1
    }
    close $fh
    foreach c $chip {
        set ports [get_ports -quiet [lindex $c 1]]
        if {![llength $ports] || ![dict exists $seen [lindex $c 1]]} {
            error "unit budget: chip-facing port [lindex $c 1] has no budget"
        }
        fl_unit_chip_port [lindex $c 1] [lindex $c 0] [lrange $c 2 end]
    }
    # Every port has a budget: a port the file misses is an error, not a silent default.
    foreach p [concat [all_inputs -no_clocks] [all_outputs]] {
        regsub {\[[0-9]+\]$} [get_name $p] {} base
        if {![dict exists $seen $base]} { error "unit budget: port $base has none" }
    }
}

if {[info exists ::env(FL_UNIT_BUDGETS)] && $::env(FL_UNIT_BUDGETS) != ""} {
    fl_unit_port_delays $::env(FL_UNIT_BUDGETS)
} else {
    fl_top_port_delays
    # Timing exception: test_en (the clock gates' test enable) is static and tied to 0 in
    # functional use; the flow inserts no scan chain, so only functional mode is timed. The
    # input delay above still applies to it.
    if {[llength [get_ports -quiet test_en]] > 0} {
        set_case_analysis 0 [get_ports test_en]
    }
}
