# Reset timing after buffering

# Time the reset ports from here on
# The constraints leave them untimed until the resizer has buffered their nets.
# Clock tree synthesis writes the constraints again, so every later step keeps
# the reset paths.
foreach name {i_rst_n i_presetn} {
  set port [get_ports -quiet $name]
  if {[llength $port] > 0} {
    puts "time_resets: timing $name"
    unset_path_exceptions -from $port
  }
}
