rtl/sva/mpf_acc_checker.sv
rtl/sva/mpf_chase_checker.sv
rtl/sva/mpf_dep_checker.sv
rtl/sva/mpf_link_checker.sv
rtl/sva/mpf_regs_checker.sv
rtl/sva/mpf_req_checker.sv
rtl/sva/mpf_stride_checker.sv
rtl/sva/mpf_xlat_checker.sv
rtl/sva/mpf_link_ob_checker.sv
