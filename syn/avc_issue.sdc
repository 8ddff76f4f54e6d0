# Lane issue and chaining scoreboard constraints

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
# The logic outside a registered port takes 40% of the period, as at the VCU
# and the MAU. For hold, the outside launch gives at least 25 ps and the
# outside capture needs nothing after the edge.
set outside_delay [expr {0.40 * $period}]
set input_hold_delay 25
set output_hold_delay 0

# Registered inputs and outputs
# Every port starts with the registered-port budget, and the groups below
# replace it where the far side differs. i_rst_n is a synchronous reset and is
# timed as data. It also lowers the valid outputs in a reset cycle through one
# gate, so the output delays cover it too. The dispatch ends in the dispatch
# stage register, and the error status is a register.
set_input_delay -clock i_clk -max $outside_delay [all_inputs -no_clocks]
set_input_delay -clock i_clk -min $input_hold_delay [all_inputs -no_clocks]
set_output_delay -clock i_clk -max $outside_delay [all_outputs]
set_output_delay -clock i_clk -min $output_hold_delay [all_outputs]

# Steps to the FUs
# o_step_valid and o_step leave registers, and each FU takes the step into its
# own issue logic with the registered-port budget.
set step_outputs [get_ports {o_step_valid o_step}]
set_output_delay -clock i_clk -max $outside_delay $step_outputs
set_output_delay -clock i_clk -min $output_hold_delay $step_outputs

# Ready of the FUs and of the MAU
# An FU or the MAU can form its ready in the cycle from the step or beat that
# it sees, because o_step_valid and o_opnd_valid never wait for ready. The MAU's
# constraints let o_opnd_ready leave by 60% of the period, and the FUs get the
# same. The 40% left here is for the take, which ends at the issue registers,
# the accept positions and the beat buffer.
set ready_delay [expr {0.60 * $period}]
set ready_inputs [get_ports {i_step_ready i_opnd_ready}]
set_input_delay -clock i_clk -max $ready_delay $ready_inputs
set_input_delay -clock i_clk -min $input_hold_delay $ready_inputs

# Completion reports from the FUs
# Each FU sends the same report to the VCU, whose constraints give it the
# registered-port budget. Here it ends at W, which removes the register in
# the next cycle.
set completion_inputs [get_ports {i_cpl_valid i_cpl}]
set_input_delay -clock i_clk -max $outside_delay $completion_inputs
set_input_delay -clock i_clk -min $input_hold_delay $completion_inputs

# VCU notices
# The VCU drives the notices from registers, the valids through its reset
# gate, and they end at registers here (the dispatch stage, the entry table
# and the issue registers), so they keep the registered-port budget. The MAU
# gives them 30% because it decodes them through to its outputs in the same
# cycle, which this block never does.
set notice_inputs [get_ports {i_kill_valid i_kill_mask i_ans_event_valid i_ans_event
  i_irq_accept_valid i_irq_accept i_ret_valid i_ret}]
set_input_delay -clock i_clk -max $outside_delay $notice_inputs
set_input_delay -clock i_clk -min $input_hold_delay $notice_inputs

# Register read port
# The register file registers the read at the edge, so o_rf_read_valid and
# o_rf_read_reg keep the registered-port budget. The data comes back in the
# next cycle from the register file's array and its 32-to-1 read mux, which
# take 70% of the period. It only enters the beat buffer here, so 30% is
# left for the buffer's write select.
set read_outputs [get_ports {o_rf_read_valid o_rf_read_reg}]
set_output_delay -clock i_clk -max $outside_delay $read_outputs
set_output_delay -clock i_clk -min $output_hold_delay $read_outputs
set read_data_delay [expr {0.70 * $period}]
set_input_delay -clock i_clk -max $read_data_delay [get_ports i_rf_read_data]
set_input_delay -clock i_clk -min $input_hold_delay [get_ports i_rf_read_data]

# Operand beats to the MAU
# o_opnd_valid and o_opnd leave the beat buffer's registers, and the MAU's
# constraints give its i_opnd_valid and i_opnd the registered-port budget.
set operand_outputs [get_ports {o_opnd_valid o_opnd}]
set_output_delay -clock i_clk -max $outside_delay $operand_outputs
set_output_delay -clock i_clk -min $output_hold_delay $operand_outputs

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
