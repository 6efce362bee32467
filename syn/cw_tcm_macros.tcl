# two rows of four macros, each bank's two columns side by side, with the clock
# pins of both rows at the edges of the logic band between them
set columns {5 31.33 57.66 83.99}
for {set bank 0} {$bank < 4} {incr bank} {
  for {set col 0} {$col < 2} {incr col} {
    set name "gen_bank\\\[$bank\\\].u_bank.u_ram.gen_macro.gen_col\\\[$col\\\].gen_2048x39.u_macro"
    set x [lindex $columns [expr {($bank % 2) * 2 + $col}]]
    if {$bank < 2} {
      place_macro -macro_name $name -location [list $x 4] -orientation R0
    } else {
      place_macro -macro_name $name -location [list $x 254.6] -orientation MX
    }
  }
}
