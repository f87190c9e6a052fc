create_clock -name clk -period 2500 [get_ports clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# unit runs
# a unit laid out on its own meets flops of the other units at its ports, and
# those flops sit on the same clock tree. MPF_IO_LATENCY (ps), set by the
# layout targets of syn/syn.mk and never for mpf_top, is that tree's insertion
# delay at the launching and capturing flops. It is added to the input delays
# and taken from the output delays as numbers, because the flow propagates
# every clock after clock tree synthesis, a virtual one included, and would
# drop a latency set on a clock
set io_latency 0
if {[info exists ::env(MPF_IO_LATENCY)]} {
  set io_latency $::env(MPF_IO_LATENCY)
}

# port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# inputs
# max 500 ps is the launching flop's clock-to-q and the wire across the core,
# min 50 ps is a fast clock-to-q with nothing after it
set_input_delay -clock clk -max [expr {500 + $io_latency}] $inputs
set_input_delay -clock clk -min [expr {50 + $io_latency}] $inputs

# L2 and L2 TLB responses cross from the edge of the core, so they get 750 ps
set memory_inputs [get_ports -quiet -filter "direction == input" {m_l2_* m_tlb_*}]
if {[llength $memory_inputs] > 0} {
  set_input_delay -clock clk -max [expr {750 + $io_latency}] $memory_inputs
}

# outputs
# every receiver registers what it takes from the block, so max 500 ps is its
# wire and setup, and min -20 ps holds each output for a 20 ps hold time with
# no wire delay credited
set_output_delay -clock clk -max [expr {500 - $io_latency}] $outputs
set_output_delay -clock clk -min [expr {-20 - $io_latency}] $outputs
