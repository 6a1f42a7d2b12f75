# Reset timed again after placement

# Take back the cut that the floorplan hook made, so that repair after placement
# and every later stage time the reset like any data input.
puts "layout: reset paths timed"
unset_path_exceptions -from [get_ports i_rst_n]
