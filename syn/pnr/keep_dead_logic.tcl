# The sign-off proves every kept module of the routed netlist against its RTL
# port by port, and a module output that no neighbour reads is still compared
# there. Dead logic is therefore left in place, where the flow would remove it
# across module boundaries and leave such outputs, and the box inputs that only
# they used, without a driver.
rename eliminate_dead_logic ""
proc eliminate_dead_logic {args} {
  puts "dead logic kept for the proof of the kept modules"
}
