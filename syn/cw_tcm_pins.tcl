# clock at the middle of the logic band
place_pin -pin_name clk -layer M4 -location {0 212.6} -pin_size {0.2 0.024}
