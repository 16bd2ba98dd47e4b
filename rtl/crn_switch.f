rtl/crn_pkg.sv
rtl/crn_ram_1r1w.sv
rtl/crn_fifo.sv
rtl/crn_acq_in_link.sv
rtl/crn_acq_in_desc.sv
rtl/crn_acq_in_segbuf.sv
rtl/crn_acq_in_pe.sv
rtl/crn_acq_in_lost.sv
rtl/crn_acq_in_stream.sv
rtl/crn_acq_in.sv
rtl/crn_circuit_cal.sv
rtl/crn_circuit.sv
rtl/crn_xbar_sched.sv
rtl/crn_xbar_ledger.sv
rtl/crn_xbar_queue_bank.sv
rtl/crn_xbar_queue.sv
rtl/crn_xbar_pe.sv
rtl/crn_xbar.sv
rtl/crn_mem_br_ctx.sv
rtl/crn_mem_br.sv
rtl/crn_req_br_split.sv
rtl/crn_req_br_rob.sv
rtl/crn_req_br_wdata.sv
rtl/crn_req_br_wcmd.sv
rtl/crn_req_br.sv
rtl/crn_tracker_grant.sv
rtl/crn_tracker_mod.sv
rtl/crn_tracker.sv
rtl/crn_ctl_net_arb.sv
rtl/crn_ctl_net_bucket.sv
rtl/crn_ctl_net.sv
rtl/crn_order.sv
rtl/crn_regs_stream.sv
rtl/crn_regs_ports.sv
rtl/crn_regs_order.sv
rtl/crn_regs_mod.sv
rtl/crn_regs.sv
rtl/crn_contain_log.sv
rtl/crn_contain_acq.sv
rtl/crn_contain_pe.sv
rtl/crn_contain_axi.sv
rtl/crn_contain_mem.sv
rtl/crn_contain_seq.sv
rtl/crn_contain.sv
rtl/crn_stats_counter.sv
rtl/crn_stats.sv
rtl/crn_switch.sv
