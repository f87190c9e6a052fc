[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . mpf_link_queue.v link_queue_shadow.sv link_queue_props.sv link_queue_formal.sv --top link_queue_formal
prep -top link_queue_formal

[files]
../../rtl/mpf_link_queue.v
../../rtl/mpf_defs.vh
link_queue_shadow.sv
link_queue_props.sv
link_queue_formal.sv
