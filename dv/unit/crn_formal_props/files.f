rtl/crn_pkg.sv
rtl/crn_fifo.sv
rtl/crn_ram_1r1w.sv
-v rtl/macro/fakeregfile_128x64.sv
-v rtl/macro/fakeregfile_64x64.sv
-v rtl/macro/fakeregfile_32x46.sv
rtl/crn_order.sv
rtl/crn_acq_in_segbuf.sv
rtl/crn_tracker_grant.sv
rtl/crn_tracker_mod.sv
rtl/crn_tracker.sv
rtl/crn_req_br_rob.sv
rtl/crn_req_br_wcmd.sv
rtl/crn_acq_in_link.sv
rtl/crn_ctl_net_arb.sv
rtl/crn_ctl_net_bucket.sv
rtl/crn_ctl_net.sv
rtl/crn_xbar_pe.sv
formal/order_flush/crn_order_flush_prop.sv
formal/order_flush/crn_order_rings_prop.sv
formal/acq_in_segbuf/crn_acq_in_segbuf_prop.sv
formal/tracker_tags/crn_tracker_tags_prop.sv
formal/req_br_rob/crn_req_br_rob_prop.sv
formal/req_br_wcmd/crn_req_br_wcmd_prop.sv
formal/common/crn_containment_driver.sv
formal/common/crn_credit_receiver.sv
formal/acq_in_contain/crn_acq_in_contain_prop.sv
formal/xbar_pe_contain/crn_xbar_pe_contain_prop.sv
formal/ctl_net_contain/crn_ctl_net_contain_prop.sv
dv/unit/crn_formal_props/tb_crn_formal_props.sv
