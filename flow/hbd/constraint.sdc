# Timing constraints of the half-band decimator: one 300 MHz clock, a budget on every other
# port.
# ASAP7 libraries count time in picoseconds and capacitance in femtofarads.
current_design hbd_top

set clk_period 3333
create_clock -name aclk -period $clk_period [get_ports aclk]

# Jitter and the skew left after clock tree synthesis, as margin on every check.
set_clock_uncertainty -setup 100 [get_clocks aclk]
set_clock_uncertainty -hold 20 [get_clocks aclk]

# Interface budget: the logic outside the block may use 40 % of the cycle on each side. Every
# output comes from a flop and every input reaches a flop through a few gates of handshake or
# decode logic, so the block needs little of the cycle at its boundary.
set io_budget 0.40
set io_delay [expr {$clk_period * $io_budget}]

# aresetn is timed as an ordinary input. Its assertion is asynchronous and needs no timing; its
# de-assertion reaches the block only through the reset synchroniser, whose flops clear
# asynchronously but release on the clock, so everything else sees a synchronous reset.
set data_inputs [all_inputs -no_clocks]

# The budget is the latest a port may settle; the earliest is the clock edge itself. A
# neighbouring flop's clock-to-output, wire and hold requirement are taken as zero, so the hold
# checks time every port path as it is laid out and hold repair buffers the short ones.
set_input_delay -max $io_delay -clock aclk $data_inputs
set_input_delay -min 0 -clock aclk $data_inputs
set_output_delay -max $io_delay -clock aclk [all_outputs]
set_output_delay -min 0 -clock aclk [all_outputs]

# A neighbouring block drives each input through a small buffer and each output drives about
# four gate inputs plus a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
