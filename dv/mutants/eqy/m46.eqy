[gold]
read_slang -I@root@/rtl @root@/rtl/mpf_chase.v @root@/rtl/mpf_chase_alloc.v @root@/rtl/mpf_chase_engine.v @root@/rtl/mpf_chase_event.v @root@/rtl/mpf_chase_pick.v @root@/rtl/mpf_chase_report.v @root@/rtl/mpf_chase_walk.v @root@/rtl/mpf_ram_1r1w.v --top mpf_chase
prep -top mpf_chase

[gate]
read_slang -I@root@/rtl @work@/mpf_chase.v @root@/rtl/mpf_chase_alloc.v @root@/rtl/mpf_chase_engine.v @root@/rtl/mpf_chase_event.v @root@/rtl/mpf_chase_pick.v @root@/rtl/mpf_chase_report.v @root@/rtl/mpf_chase_walk.v @root@/rtl/mpf_ram_1r1w.v --top mpf_chase
prep -top mpf_chase

[strategy sat]
use sat
depth 1
