# Reset timing from placement on

# Lift the reset cut before the floorplan's constraints are written, so placement buffers
# the reset net and every later stage times its recovery and removal.
puts "reset_timing: timing rst_ni from placement on"
unset_path_exceptions -from [get_ports rst_ni]
