[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -D MPF_SMALL mpf_chase_engine.v chase_engine_shadow.sv chase_engine_props.sv chase_engine_formal.sv --top chase_engine_formal
prep -top chase_engine_formal

[files]
../../rtl/mpf_defs.vh
../../rtl/mpf_chase_engine.v
chase_engine_shadow.sv
chase_engine_props.sv
chase_engine_formal.sv
