[tasks]
full_width
narrow_line

[options]
mode bmc
full_width: depth 6
narrow_line: depth 140

[engines]
full_width: abc bmc3
narrow_line: abc bmc3

[script]
full_width: read_slang -I . mpf_req_filter.v req_filter_window.sv req_filter_formal.sv --top req_filter_formal
narrow_line: read_slang -I . -G DENSE=1 -D MPF_DEFS_VH -D MPF_PA_LINE_W=2 -D MPF_FILTER_ENTRIES=64 -D MPF_FILTER_IDX_W=6 mpf_req_filter.v req_filter_window.sv req_filter_formal.sv --top req_filter_formal
prep -top req_filter_formal

[files]
../../rtl/mpf_req_filter.v
../../rtl/mpf_defs.vh
req_filter_window.sv
req_filter_formal.sv
