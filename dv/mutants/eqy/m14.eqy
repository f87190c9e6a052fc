[gold]
read_slang -I@root@/rtl @root@/rtl/mpf_link_update.v @root@/rtl/mpf_link_add.v --top mpf_link_update
prep -top mpf_link_update

[gate]
read_slang -I@root@/rtl @work@/mpf_link_update.v @root@/rtl/mpf_link_add.v --top mpf_link_update
prep -top mpf_link_update

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
