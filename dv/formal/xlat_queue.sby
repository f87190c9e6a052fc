[tasks]
direct
notice

[options]
mode prove

[engines]
abc pdr

[script]
direct: read_slang -I . -G DEPTH=4 -G LANES=2 -G BYPASS=1 -G COUNT_W=3 mpf_xlat_queue.v xlat_queue_shadow.sv xlat_queue_formal.sv --top xlat_queue_formal
notice: read_slang -I . -G DEPTH=10 -G LANES=4 -G BYPASS=0 -G COUNT_W=4 mpf_xlat_queue.v xlat_queue_shadow.sv xlat_queue_formal.sv --top xlat_queue_formal
prep -top xlat_queue_formal

[files]
../../rtl/mpf_xlat_queue.v
../../rtl/mpf_defs.vh
xlat_queue_shadow.sv
xlat_queue_formal.sv
