# Andradite-VCU constraints

# Clock
set period 2500
create_clock -name i_clk -period $period [get_ports i_clk]

# Clock uncertainty
# Setup keeps 50 ps for jitter and for the slack that later changes take, and
# hold keeps 10 ps for skew that the extraction does not see.
set setup_uncertainty 50
set hold_uncertainty 10
set_clock_uncertainty -setup $setup_uncertainty [get_clocks i_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks i_clk]

# Port budgets
# The logic outside a registered port takes 40% of the period. The write
# request and grant form the one combinational path through the block, so the
# functional unit gets 30% on each side and the tag mux and group compare keep
# the middle 40%. For hold, the outside launch gives at least 25 ps and the
# outside capture needs nothing after the edge.
set outside_delay [expr {0.40 * $period}]
set grant_outside_delay [expr {0.30 * $period}]
set input_hold_delay 25
set output_hold_delay 0

# Registered inputs and outputs
# i_rst_n is a synchronous reset and is timed as data. It also reaches the
# valid, grant and clock-enable outputs through one gate, because these must be
# low in a reset cycle, so the output delays below cover it too. The dispatch
# payload reaches o_disp_ready through the FU and lane lookup of the clocks it
# needs, and keeps the registered-port budget on both sides.
set_input_delay -clock i_clk -max $outside_delay [all_inputs -no_clocks]
set_input_delay -clock i_clk -min $input_hold_delay [all_inputs -no_clocks]
set_output_delay -clock i_clk -max $outside_delay [all_outputs]
set_output_delay -clock i_clk -min $output_hold_delay [all_outputs]

# Write request and grant
# These replace the values above for the same ports.
set grant_inputs [get_ports {i_wr_req_valid i_wr_req}]
set grant_outputs [get_ports {o_wr_grant o_wr_elem_limit}]
set_input_delay -clock i_clk -max $grant_outside_delay $grant_inputs
set_input_delay -clock i_clk -min $input_hold_delay $grant_inputs
set_output_delay -clock i_clk -max $grant_outside_delay $grant_outputs
set_output_delay -clock i_clk -min $output_hold_delay $grant_outputs

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
