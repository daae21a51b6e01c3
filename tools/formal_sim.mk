# Simulator command for the benches of formal/, read by formal/formal.mk
#
# The time unit is set here because the RTL files carry none. Poppy exits 1 on
# $error or a failed assertion, and stopping after ten keeps a failing log
# short. FORMAL_SIM_EXCERPT prints the first failures of a log.
FORMAL_SIM := poppy sim --timescale 1ns/1ps --stop-after-errors 10
FORMAL_SIM_EXCERPT := grep -m 5 -A 1 '^ERROR:'
