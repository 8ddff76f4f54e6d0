# Memory address unit constraints

# Clock
set period 2500
create_clock -name i_clk -period $period [get_ports i_clk]

# Clock uncertainty
# These are the VCU's figures. Setup keeps 50 ps for jitter and for the slack
# that later changes take, and hold keeps 10 ps for skew that the extraction
# does not see.
set setup_uncertainty 50
set hold_uncertainty 10
set_clock_uncertainty -setup $setup_uncertainty [get_clocks i_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks i_clk]

# Port budgets
# The logic outside a registered port takes 40% of the period, as at the VCU.
# For hold, the outside launch gives at least 25 ps and the outside capture
# needs nothing after the edge.
set outside_delay [expr {0.40 * $period}]
set input_hold_delay 25
set output_hold_delay 0

# Registered inputs and outputs
# i_rst_n is a synchronous reset and is timed as data. It also lowers the
# ready and valid outputs in a reset cycle through one gate, so the output
# delays below cover it too.
set_input_delay -clock i_clk -max $outside_delay [all_inputs -no_clocks]
set_input_delay -clock i_clk -min $input_hold_delay [all_inputs -no_clocks]
set_output_delay -clock i_clk -max $outside_delay [all_outputs]
set_output_delay -clock i_clk -min $output_hold_delay [all_outputs]

# VCU notices to translation reports and memory accesses
# A kill, trap, trim or interrupt accept withdraws the reports and the access
# of its record in the cycle of the notice, so the notices reach o_xlate_valid
# and o_mem_valid through the record's kill and stop decode. The path starts
# at the VCU's kill and answer logic and ends at the VCU's translation
# registers, so the cycle is split as at the VCU's write grant: 30% for the
# VCU on each side and 40% for the decode here. These replace the values above
# for the same ports. A kill finds its record after this cycle's retire
# record, so i_ret_valid and i_ret reach the same outputs. They keep the
# registered-port budget, which leaves them the tighter 30% here.
set notice_delay [expr {0.30 * $period}]
set notice_inputs [get_ports {i_kill_valid i_kill_mask i_ans_event_valid i_ans_event
  i_irq_accept_valid i_irq_accept}]
set gated_outputs [get_ports {o_xlate_valid o_mem_valid}]
set_input_delay -clock i_clk -max $notice_delay $notice_inputs
set_input_delay -clock i_clk -min $input_hold_delay $notice_inputs
set_output_delay -clock i_clk -max $notice_delay $gated_outputs
set_output_delay -clock i_clk -min $output_hold_delay $gated_outputs

# Memory acknowledge
# The memory side raises i_mem_ready only while o_mem_valid is high, so the
# acknowledge comes back inside the cycle. o_mem_valid leaves by 70% of the
# period (above), the memory side gets 10% to answer, and the acknowledge
# arrives at 80%, which leaves 20% for the transfer logic here.
set mem_ready_delay [expr {0.80 * $period}]
set_input_delay -clock i_clk -max $mem_ready_delay [get_ports i_mem_ready]
set_input_delay -clock i_clk -min $input_hold_delay [get_ports i_mem_ready]

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
