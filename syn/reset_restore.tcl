# Restore reset paths after the floorplan

# Remove the cut before the floorplan writes its SDC, so every later step
# times i_rst_n like any other input.
unset_path_exceptions -from [get_ports i_rst_n]
puts "floorplan: paths from i_rst_n are timed again"
