# Reset timing from the clock tree on

# Drop the exceptions of the reset ports that TIMED_RESET_PORTS names, before
# the tree's repair and before the stage writes its constraints, which every
# later stage reads. Recovery and removal from these ports are timed from here.
foreach port $::env(TIMED_RESET_PORTS) {
  unset_path_exceptions -from [get_ports $port]
  puts "timed_reset: exceptions from $port removed"
}
