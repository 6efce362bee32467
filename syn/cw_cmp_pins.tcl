# clock beside the alarm outputs, and the mask next to the armed flag it gates
place_pin -pin_name clk -layer M5 -location {40 0} -pin_size {0.024 0.2}
place_pin -pin_name cmp_rail_a -layer M5 -location {38 0} -pin_size {0.024 0.2}
place_pin -pin_name cmp_rail_b_n -layer M5 -location {42 0} -pin_size {0.024 0.2}
place_pin -pin_name cmp_alarm -layer M5 -location {44 0} -pin_size {0.024 0.2}
place_pin -pin_name cmp_window_a -layer M5 -location {36 0} -pin_size {0.024 0.2}
place_pin -pin_name cmp_window_b -layer M5 -location {46 0} -pin_size {0.024 0.2}
place_pin -pin_name cmp_third_alarm -layer M5 -location {34 0} -pin_size {0.024 0.2}
place_pin -pin_name cmp_mask -layer M5 -location {30 0} -pin_size {0.024 0.2}
place_pin -pin_name cmp_armed -layer M5 -location {31 0} -pin_size {0.024 0.2}
