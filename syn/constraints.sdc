create_clock -name clk -period 2500 [get_ports clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# unit runs
# a unit laid out on its own meets flops of the other units at its ports, and
# those flops sit on the same clock tree. MPF_IO_LATENCY (ps), set by the
# layout targets of syn/syn.mk and never for mpf_top, times the ports against
# a virtual clock whose latency stands for that tree's insertion delay at the
# launching and capturing flops, so that the port delays below keep their
# meaning once the unit's own clock is propagated
set io_clock clk
if {[info exists ::env(MPF_IO_LATENCY)] && $::env(MPF_IO_LATENCY) > 0} {
  create_clock -name clk_io -period 2500
  set_clock_latency $::env(MPF_IO_LATENCY) [get_clocks clk_io]
  set io_clock clk_io
}

# port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# inputs
# max 500 ps is the launching flop's clock-to-q and the wire across the core,
# min 50 ps is a fast clock-to-q with nothing after it
set_input_delay -clock $io_clock -max 500 $inputs
set_input_delay -clock $io_clock -min 50 $inputs

# L2 and L2 TLB responses cross from the edge of the core, so they get 750 ps
set memory_inputs [get_ports -quiet -filter "direction == input" {m_l2_* m_tlb_*}]
if {[llength $memory_inputs] > 0} {
  set_input_delay -clock $io_clock -max 750 $memory_inputs
}

# outputs
# every receiver registers what it takes from the block, so max 500 ps is its
# wire and setup, and min -20 ps holds each output for a 20 ps hold time with
# no wire delay credited
set_output_delay -clock $io_clock -max 500 $outputs
set_output_delay -clock $io_clock -min -20 $outputs
