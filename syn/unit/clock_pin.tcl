# Flow hook (PRE_IO_PLACEMENT_TCL, syn/unit/config.mk): the clock pin
# placed alone at the middle of the left edge, with no other pin within 1 um of it. With
# PLACE_PINS_ARGS at one track between pins (syn/unit/config.mk) the pin placer can put the
# clock pin on the track next to two data pins; the clock net's wider spacing rule is then
# broken at the pin (router DRC "Metal Spacing" between clk and its neighbours on M4).
set fl_block [ord::get_db_block]
set fl_die [$fl_block getDieArea]
set fl_dbu [$fl_block getDefUnits]
set fl_ymid [expr {(([$fl_die yMin] + [$fl_die yMax]) / 2) / double($fl_dbu)}]
place_pin -pin_name clk -layer $::env(IO_PLACER_H) -location [list 0 $fl_ymid] \
  -force_to_die_boundary
set ::env(PLACE_PINS_ARGS) "[env_var_or_empty PLACE_PINS_ARGS] -exclude\
  left:[expr {$fl_ymid - 1.0}]-[expr {$fl_ymid + 1.0}]"
