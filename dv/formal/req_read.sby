[tasks]
safety
progress

[options]
safety: mode prove
progress: mode bmc
progress: depth 8

[engines]
safety: abc pdr
progress: abc bmc3

[script]
safety: read_slang -I . --single-unit req_read_defs.vh mpf_req_filter.v mpf_req.v req_read_shadow.sv req_read_formal.sv --top req_read_formal
progress: read_slang -I . --single-unit -G PROGRESS=1 req_read_defs.vh mpf_req_filter.v mpf_req.v req_read_shadow.sv req_read_formal.sv --top req_read_formal
prep -top req_read_formal

[files]
../../rtl/mpf_req.v
../../rtl/mpf_req_filter.v
../../rtl/mpf_defs.vh
req_read_defs.vh
req_read_shadow.sv
req_read_formal.sv
