# Power of a netlist from simulated switching activity (SAIF)
# Environment: POWER_LIBS (Liberty files, macros last), POWER_NETLIST, POWER_TOP, POWER_SDC,
# POWER_ACTIVITY, POWER_SCOPE (instance of the top in the activity file), POWER_REPORT
foreach name {POWER_LIBS POWER_NETLIST POWER_TOP POWER_SDC POWER_ACTIVITY POWER_SCOPE POWER_REPORT} {
  if {![info exists ::env($name)]} {
    puts "power: $name is not set"
    exit 1
  }
}

foreach lib $::env(POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)
read_saif -scope $::env(POWER_SCOPE) $::env(POWER_ACTIVITY)

# Nets without activity in the file would fall back to default rates, so say how many there are.
report_activity_annotation
report_power -digits 6 > $::env(POWER_REPORT)
exit 0
