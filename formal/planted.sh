#!/bin/sh
# deliberate test faults: each is applied to a copy of the rtl under the build folder, and the
# proof's property checked on it to a bounded depth must fail
# the old text may span lines, and a proof with tasks names the task to run
# usage: formal/planted.sh BUILD_DIR
set -u
build=$(realpath -m "${1:-build}/formal/planted")
depth=20
status=0

plant() {
  name=$1
  proof=$2
  file=$3
  old=$4
  new=$5
  task=${6:-}
  copy=$build/$name
  rm -rf "$copy"
  mkdir -p "$copy/formal"
  cp -r rtl "$copy/rtl"
  cp -r "formal/$proof" "$copy/formal/$proof"
  cp -r formal/common "$copy/formal/common"

  found=$(OLD=$old perl -0777 -ne 'print scalar(() = /\Q$ENV{OLD}\E/g)' "$copy/$file")
  if [ "$found" != 1 ]; then
    printf '%-5s %-24s old text found %s times in %s\n' ERROR "$name" "$found" "$file"
    status=1
    return
  fi
  OLD=$old NEW=$new perl -0777 -pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$copy/$file"

  # the proof's own files, run as a bounded check of the property alone, without the invariants,
  # so that a failure comes with a trace from reset, and with abc bmc3 where the proof uses pdr
  sby_file=$(ls "$copy/formal/$proof"/*.sby)
  strengthen=
  if grep -q 'Strengthen' "$copy/formal/$proof"/*.sv; then
    strengthen='s/^\([a-z0-9_]*: \)\{0,1\}read_slang /\1read_slang -G Strengthen=0 /'
  fi
  sed -i -e '/^depth /d' -e "s/^mode .*/mode bmc\ndepth $depth/" -e "$strengthen" \
    -e 's/^abc pdr$/abc bmc3/' "$sby_file"
  (cd "$copy/formal/$proof" && sby -f -d run "$(basename "$sby_file")" $task > ../../run.log 2>&1)
  result=$(cut -d' ' -f1 "$copy/formal/$proof/run/status" 2>/dev/null)
  [ -n "$result" ] || result=ERROR
  pattern='s/.*failed assertion.* at \([^:]*\):\([0-9]*\)\.[^ ]* step \([0-9]*\)$/\1:\2 (step \3)/p'
  failed=$(sed -n "$pattern" "$copy/run.log" | tr '\n' ' ')
  if [ "$result" = FAIL ]; then
    printf '%-5s %-24s %s\n' FAIL "$name" "$failed"
  else
    printf '%-5s %-24s not caught\n' "$result" "$name"
    status=1
  fi
}

plant reassembly_ctl_as_bulk acq_in_reassembly rtl/crn_acq_in_link.sv \
  'assign in_bulk = in_valid_q && !in_side_q.ctl;' \
  'assign in_bulk = in_valid_q;'
plant reassembly_last_dropped acq_in_reassembly rtl/crn_acq_in_link.sv \
  'assign bulk_push   = bulk_used && !bulk_bad;' \
  'assign bulk_push   = bulk_used && !bulk_bad && !(in_side_q.last && in_data_q[0]);'
plant pe_abort_without_credit xbar_pe_credit rtl/crn_xbar_pe.sv \
  "assign abort_flit = pkt_active_q && pkt_abort_q && (pkt_sent_q != '0) && bulk_open;" \
  "assign abort_flit = pkt_active_q && pkt_abort_q && (pkt_sent_q != '0) && run && !send_ctl;"
plant ctl_pulse_lost_on_send ctl_net_credit rtl/crn_ctl_net.sv \
  'end else if (!acq_ctl_credit_i[a] && link_send[a]) begin' \
  'end else if (link_send[a]) begin'
plant rings_mark_past_oldest order_flush rtl/crn_order.sv \
  'loss_seq_q[slot] <= slot_pending_q[slot] ? slot_oldest_q[slot] :' \
  'loss_seq_q[slot] <= 1'"'"'b0 ? slot_oldest_q[slot] :' rings2
plant segbuf_hold_ignored acq_in_segbuf rtl/crn_acq_in_segbuf.sv \
  'owing[ring] = (hold_i[ring] || unread_o[ring]) && !gone_q[ring] && !lost_i[ring];' \
  'owing[ring] = unread_o[ring] && !gone_q[ring] && !lost_i[ring];' beats8
plant segbuf_lost_after_add acq_in_segbuf rtl/crn_acq_in_segbuf.sv \
  'gone_q <= (gone_q | lost_i) & ~take_i;' \
  'gone_q <= gone_q | lost_i;' beats8

plant advert_late_after_clear acq_in_contain rtl/crn_acq_in_link.sv \
  "paced_advert[index] = run_q && !fence_i && (paced_advert_q[index] != '0);" \
  "paced_advert[index] = run_q && !fence_i && !fence_q && (paced_advert_q[index] != '0);" \
  barrier
plant bulk_pulse_while_fenced acq_in_contain rtl/crn_acq_in_link.sv \
  "assign bulk_pulse = run_q && !fence_i && (bulk_owed_q != '0);" \
  "assign bulk_pulse = run_q && (bulk_owed_q != '0);" bulk
plant bulk_owed_kept_by_clear acq_in_contain rtl/crn_acq_in_link.sv \
  "end else if (clear_i) begin
      bulk_owed_q <= BulkCredits;" \
  "end else if (clear_i) begin
      bulk_owed_q <= bulk_owed_q + BulkCredits;" bulk
plant grant_lost_at_fence acq_in_contain rtl/crn_acq_in_link.sv \
  'paced_grant_q <= paced_take | (paced_grant_q & {PacedClasses{fence_i}});' \
  'paced_grant_q <= paced_take;' events
plant pe_pulse_counted_fenced xbar_pe_contain rtl/crn_xbar_pe.sv \
  "link_credit_i.bulk && run && !((bulk_credit_q == CreditMax) && !send_bulk);" \
  "link_credit_i.bulk && !((bulk_credit_q == CreditMax) && !send_bulk);"
plant pe_credit_kept_by_clear xbar_pe_contain rtl/crn_xbar_pe.sv \
  "end else if (clear_i) begin
      bulk_credit_q <= '0;" \
  "end else if (clear_i) begin
      bulk_credit_q <= bulk_credit_q;"
plant pe_count_short xbar_pe_contain rtl/crn_xbar_pe.sv \
  "localparam logic [CreditBits-1:0] CreditMax = CreditBits'(LinkCredits);" \
  "localparam logic [CreditBits-1:0] CreditMax = CreditBits'(LinkCredits - 1);"
plant pe_flit_sent_fenced xbar_pe_contain rtl/crn_xbar_pe.sv \
  'assign link_valid_o = valid_q && !fence_i;' \
  'assign link_valid_o = valid_q;'
plant ctl_credit_kept_by_clear ctl_net_contain rtl/crn_ctl_net.sv \
  "end else if (clear_i[a]) begin
        link_valid_q[a] <= 1'b0;
        link_trig_q[a]  <= 1'b0;
        credit_q[a]     <= '0;" \
  "end else if (clear_i[a]) begin
        link_valid_q[a] <= 1'b0;
        link_trig_q[a]  <= 1'b0;
        credit_q[a]     <= credit_q[a];"
plant ctl_count_short ctl_net_contain rtl/crn_ctl_net.sv \
  "if (credit_q[a] != '1) begin" \
  "if (credit_q[a] < CreditBits'(8)) begin"
plant ctl_pulse_lost_fenced ctl_net_contain rtl/crn_ctl_net.sv \
  'if (acq_ctl_credit_i[a] && !link_send[a]) begin' \
  'if (acq_ctl_credit_i[a] && !link_send[a] && !fence_i[a]) begin'

plant changes_contain_not_at_once order_flush rtl/crn_order.sv \
  "complete_error[stream] = lost_q[stream] || (contain_q[stream] != '0);" \
  'complete_error[stream] = lost_q[stream];' changes2
plant changes_two_losses_merged order_flush rtl/crn_order.sv \
  'if (!loss_merge[stream] && loss_valid_q[slot] &&' \
  'if (loss_valid_q[slot] &&' changes2
plant changes_second_loss_unseen order_flush rtl/crn_order.sv \
  'slot_lost_q <= slot_lost;' \
  'slot_lost_q <= slot_lost | slot_lost_q;' changes2
plant changes_floor_one_short order_flush rtl/crn_order.sv \
  'slot_reached[slot][stream] = (slot_oldest_q[slot] >= head_covered_q[stream]);' \
  'slot_reached[slot][stream] = (slot_oldest_q[slot] + 1 >= head_covered_q[stream]);' changes2
plant changes_issued_ignored order_flush rtl/crn_order.sv \
  'issued_ok_q[stream] <= (issued_q[stream] >= head_covered_q[stream]);' \
  "issued_ok_q[stream] <= 1'b1;" changes2
plant changes_contain_as_flush order_flush rtl/crn_order.sv \
  'entry_q[stream][tail_q[stream]].flush <= barrier_i[stream].flush;' \
  'entry_q[stream][tail_q[stream]].flush <= barrier_i[stream].flush || (barrier_i[stream].source == BarContain);' \
  changes2
plant changes_stop_without_barrier order_flush rtl/crn_order.sv \
  'stop_done_o[stream]  <= complete[stream] && !entry_q[stream][eval_q[stream]].flush;' \
  'stop_done_o[stream]  <= !entry_q[stream][eval_q[stream]].flush;' changes2
plant changes_loss_kept_over_arm order_flush rtl/crn_order.sv \
  '!arm_i[slot_stream_q[slot]]) begin' \
  "1'b1) begin" changes2
plant changes_waiting_loss_kept_over_arm order_flush rtl/crn_order.sv \
  'end else if (loss_take[slot] || (loss_valid_q[slot] && arm_i[loss_stream_q[slot]])) begin' \
  'end else if (loss_take[slot]) begin' changes2

if [ $status != 0 ]; then echo "planted: FAILED"; else echo "planted: every fault caught"; fi
exit $status
