# Reset timed again from the clock tree on

# Take back the cut that the floorplan hook made, so that repair after the clock
# tree and every later stage time the reset like any data input. The SDC written
# after the clock tree no longer holds the cut.
puts "layout: reset paths timed"
unset_path_exceptions -from [get_ports i_rst_n]
