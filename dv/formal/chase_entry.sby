[tasks]
entry
life

[options]
entry: mode bmc
entry: depth 8
life: mode prove
life: depth 3

[engines]
entry: abc bmc3
life: smtbmc yices

[script]
entry: read_slang -I . -D MPF_SMALL mpf_ram_1r1w.v mpf_chase_pick.v mpf_chase_event.v mpf_chase_engine.v mpf_chase_alloc.v mpf_chase_walk.v mpf_chase_report.v mpf_chase.v chase_entry_shadow.sv chase_entry_props.sv chase_entry_formal.sv --top chase_entry_formal
life: read_slang -I . -D MPF_SMALL -D MPF_LIFE_BUSY_CHECK=0 -D MPF_ENTRY_CHECKS=0 mpf_ram_1r1w.v mpf_chase_pick.v mpf_chase_event.v mpf_chase_engine.v mpf_chase_alloc.v mpf_chase_walk.v mpf_chase_report.v mpf_chase.v chase_entry_shadow.sv chase_entry_props.sv chase_life_shadow.sv chase_life_props.sv chase_entry_formal.sv --top chase_entry_formal
prep -top chase_entry_formal
memory_map
opt_clean

[files]
../../rtl/mpf_defs.vh
../../rtl/mpf_ram_1r1w.v
../../rtl/mpf_chase_pick.v
../../rtl/mpf_chase_event.v
../../rtl/mpf_chase_engine.v
../../rtl/mpf_chase_alloc.v
../../rtl/mpf_chase_walk.v
../../rtl/mpf_chase_report.v
../../rtl/mpf_chase.v
chase_entry_shadow.sv
chase_entry_props.sv
chase_entry_formal.sv
chase_life_shadow.sv
chase_life_props.sv
