# Clock port at the middle of the left edge
#
# Left to the pin placer, the clock port of the macro-dominated units landed near a corner, where the farthest
# registers lie a whole width and height away. From the middle of an edge that way is a quarter shorter, and so is
# much of the tree's latency, which every input port's hold path has to make up in buffers.
set die [[ord::get_db_block] getDieArea]
set middle [ord::dbu_to_microns [expr {([$die yMin] + [$die yMax]) / 2}]]
place_pin -pin_name clk_i -layer M4 -location [list 0 $middle] -force_to_die_boundary
puts "clock pin: clk_i at the left edge, y $middle"
