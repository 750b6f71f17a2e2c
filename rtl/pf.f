rtl/pf/sea_pf_pkg.sv
rtl/if/sea_train_if.sv
rtl/if/sea_pf_req_if.sv
rtl/if/sea_pf_probe_if.sv
rtl/if/sea_pf_answer_if.sv
rtl/if/sea_pf_hint_if.sv
rtl/if/sea_pf_use_if.sv
rtl/if/sea_pf_ctrl_if.sv
rtl/pf/sea_pf_train_front.sv
rtl/pf/sea_pf_min_tree.sv
rtl/pf/sea_pf_stride_issue.sv
rtl/pf/sea_pf_stride.sv
rtl/pf/sea_pf_hint_queue.sv
rtl/pf/sea_pf_walk.sv
rtl/pf/sea_pf_walker.sv
