# Reset untimed before placement

# Cut the paths from the reset until placement has buffered its net, because the
# unbuffered net of every register's synchronous reset would steer floorplan
# repair and timing-driven placement. The clock tree step takes the cut back.
puts "layout: reset paths untimed until placement"
set_false_path -from [get_ports i_rst_n]
