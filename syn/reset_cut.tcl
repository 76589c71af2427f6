# Cut reset paths for the floorplan

# Cut the paths from i_rst_n while its net is unbuffered, to keep its slew out
# of the floorplan's timing repair.
set_false_path -from [get_ports i_rst_n]
puts "floorplan: paths from i_rst_n are not timed in this step"
