# =============================================================================
# constraint.sdc
# Clock and port timing of the engine at 360 MHz
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clk_period 2780

create_clock -name i_clk -period $clk_period [get_ports i_clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Both AXI peers and the reset source are taken to be registers in the i_clk
# domain behind at most a short route. The maximum delay gives each of them
# 30 % of the period for its clock-to-output or setup time and that route, so
# the engine keeps 70 % at every port and a combinational feed-through keeps
# 40 %.
set io_max_delay  [expr {0.30 * $clk_period}]

# The peer is clocked from the same tree as the engine, so its outputs change
# no earlier than the tree's insertion delay plus its own clock-to-output. The
# minimum delay takes 130 ps for the two together, which is below the insertion
# delay that clock tree synthesis builds even for the smallest unit. A minimum
# of zero makes the hold repair after clock tree synthesis buffer every input.
set in_min_delay  130

# The peer's register is given 30 ps of hold time, which covers its own hold
# requirement (below 10 ps at the fast corner) and the skew between the two
# blocks.
set out_min_delay -30

set data_inputs   [all_inputs -no_clocks]
set data_outputs  [all_outputs]

set_input_delay   -max $io_max_delay  -clock i_clk $data_inputs
set_input_delay   -min $in_min_delay  -clock i_clk $data_inputs
set_output_delay  -max $io_max_delay  -clock i_clk $data_outputs
set_output_delay  -min $out_min_delay -clock i_clk $data_outputs

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
# A BUFx2 stands for the peer's output stage, and 4 fF for one register input
# plus a short route.
set_driving_cell  -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load          4.0 $data_outputs
