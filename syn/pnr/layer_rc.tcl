# Wire RC of the platform, and of M8 and M9 where a unit routes on them
source $::env(PLATFORM_DIR)/setRC.tcl

# The platform gives no RC for M8 and M9, which the estimates before
# extraction would then take as free. The resistances come from its extraction
# rules, and the capacitance is M7's as an estimate. The routed timing uses
# the extracted values.
set_layer_rc -layer M8 -resistance 8.44656E-03 -capacitance 1.47030E-01
set_layer_rc -layer M9 -resistance 8.89465E-03 -capacitance 1.47030E-01
