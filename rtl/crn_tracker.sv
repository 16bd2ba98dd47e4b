module crn_tracker
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    parameter type mem_r_t = crn_mem_r_t,
    parameter type mem_b_t = crn_mem_b_t,
    localparam int unsigned Tags = Cfg.mem_tags,
    localparam int unsigned Reqs = Cfg.req_ports,
    localparam int unsigned Ports = Cfg.mem_ports,
    localparam int unsigned SlotBits = crn_slot_bits(Cfg),
    localparam int unsigned BeatBits = BurstLenBits
) (
    input logic clk_i,
    input logic rst_ni,

    // tag requests from the requester bridges
    input  logic [Reqs-1:0]                  tag_req_i,
    input  logic [Reqs-1:0]                  tag_write_i,
    input  logic [Reqs-1:0][MemPortBits-1:0] tag_port_i,
    input  logic [Reqs-1:0][   SlotBits-1:0] tag_slot_i,
    output logic [Reqs-1:0]                  tag_gnt_o,
    output logic [Reqs-1:0][    TagBits-1:0] tag_id_o,
    output logic [Reqs-1:0]                  tag_wait_o,

    // read beats and their reorder slots
    input  logic   [Ports-1:0]                          rd_valid_i,
    input  mem_r_t [Ports-1:0]                          rd_i,
    output logic   [ Reqs-1:0][Ports-1:0]               rob_valid_o,
    output logic   [ Reqs-1:0][Ports-1:0][SlotBits-1:0] rob_slot_o,
    output logic   [ Reqs-1:0][Ports-1:0][BeatBits-1:0] rob_beat_o,
    output logic   [ Reqs-1:0][Ports-1:0][DataBits-1:0] rob_data_o,
    output logic   [ Reqs-1:0][Ports-1:0][         1:0] rob_resp_o,

    // write responses
    input  logic   [Ports-1:0]                         wr_rsp_valid_i,
    input  mem_b_t [Ports-1:0]                         wr_rsp_i,
    output logic   [ Reqs-1:0][Ports-1:0]              bresp_valid_o,
    output logic   [ Reqs-1:0][Ports-1:0][TagBits-1:0] bresp_tag_o,
    output logic   [ Reqs-1:0][Ports-1:0][        1:0] bresp_resp_o,

    // module request tags
    input  logic                   mod_open_i,
    input  logic [ StreamBits-1:0] mod_port_i,
    output logic [ ModTagBits-1:0] mod_tag_o,
    output logic                   mod_ready_o,
    input  logic                   mod_close_i,
    input  logic [ ModTagBits-1:0] mod_close_tag_i,
    output logic                   mod_timeout_o,
    output logic [ ModTagBits-1:0] mod_timeout_tag_o,

    // requester bursts taken by the memory bridges
    input logic [Ports-1:0]               issue_valid_i,
    input logic [Ports-1:0][ TagBits-1:0] issue_tag_i,
    input logic [Ports-1:0][BeatBits-1:0] issue_len_i,
    input logic [Ports-1:0]               issue_drop_i,

    // containment
    input  logic [Ports-1:0] mem_fence_i,
    input  logic [Ports-1:0] mem_clear_i,
    output logic [Ports-1:0] mem_quiet_o,
    input  logic [ Reqs-1:0] req_fence_i,
    input  logic [ Reqs-1:0] req_clear_i,
    output logic [ Reqs-1:0] req_quiet_o,

    // state kept for containment
    output logic [Tags-1:0]              tag_busy_o,
    output logic [Tags-1:0][ReqBits-1:0] tag_owner_o,

    output logic     err_valid_o,
    output crn_err_t err_o,

    input crn_sw_cfg_t sw_cfg_i
);

  localparam int unsigned LimitBits = $bits(sw_cfg_i.mem_timeout);
  // one bit wider than the limit, so a busy tag is caught before its age wraps
  localparam int unsigned TimeBits = LimitBits + 1;
  localparam int unsigned HeldBits = $clog2(Cfg.req_max_tags + 1);
  localparam int unsigned FreedBits = $clog2(2 * Ports + 1);
  localparam int unsigned IdHighBits = MemIdBits - TagBits;

  // tag table
  logic [Tags-1:0] busy_q;
  logic [Tags-1:0] write_q;
  logic [Tags-1:0] expired_q;
  logic [Tags-1:0][ReqBits-1:0] owner_q;
  logic [2**ReqBits-1:0] req_fence_pad;
  logic [2**ReqBits-1:0] req_clear_pad;

  // owner ids above the last requester never occur; the pads keep the selects in range
  assign req_fence_pad = (2**ReqBits)'(req_fence_i);
  assign req_clear_pad = (2**ReqBits)'(req_clear_i);
  logic [Tags-1:0][MemPortBits-1:0] port_q;
  logic [Tags-1:0][SlotBits-1:0] slot_q;
  logic [Tags-1:0][BeatBits-1:0] beat_q;
  logic [Tags-1:0][TimeBits-1:0] start_q;

  // containment state of each tag
  logic [Tags-1:0] issued_q;
  logic [Tags-1:0][BeatBits-1:0] len_q;
  logic [Tags-1:0] errpend_q;
  logic [Tags-1:0] done_q;
  logic [Tags-1:0] orphan_q;
  logic [Tags-1:0] release_q;
  logic [Tags-1:0] full_q;
  logic [Tags-1:0] ended_q;

  // bridge reports of the last cycle and the state that includes them
  logic [Ports-1:0][Tags-1:0] report_hit_q;
  logic [Ports-1:0] report_drop_q;
  logic [Ports-1:0][BeatBits-1:0] report_len_q;
  logic [TimeBits-1:0] report_time_q;
  logic [Tags-1:0] report_any;
  logic [Tags-1:0] issued_now;
  logic [Tags-1:0][BeatBits-1:0] len_now;
  logic [Tags-1:0] errpend_now;
  logic [Tags-1:0] release_now;

  logic [Ports-1:0] mem_fence_q;
  logic [Reqs-1:0] req_fence_q;
  logic [Reqs-1:0] tag_req;

  logic [Reqs-1:0] gnt;
  logic [Reqs-1:0][TagBits-1:0] gnt_tag;
  logic [Reqs-1:0][FreedBits-1:0] freed;
  logic [Reqs-1:0][HeldBits-1:0] held;
  logic [Tags-1:0] gnt_mask;
  logic [Tags-1:0] free_mask;

  logic [TimeBits-1:0] now_q;

  // response input stage
  logic [Ports-1:0] rd_valid_q;
  logic [Ports-1:0][MemIdBits-1:0] rd_id_q;
  logic [Ports-1:0][DataBits-1:0] rd_data_q;
  logic [Ports-1:0][1:0] rd_resp_q;
  logic [Ports-1:0] rd_last_q;
  logic [Ports-1:0] wr_valid_q;
  logic [Ports-1:0][MemIdBits-1:0] wr_id_q;
  logic [Ports-1:0][1:0] wr_resp_q;

  // lookup
  logic [Ports-1:0][TagBits-1:0] rd_tag;
  logic [Ports-1:0] rd_hit;
  logic [Ports-1:0][ReqBits-1:0] rd_owner;
  logic [Ports-1:0][SlotBits-1:0] rd_slot;
  logic [Ports-1:0][BeatBits-1:0] rd_beat;
  logic [Ports-1:0][TagBits-1:0] wr_tag;
  logic [Ports-1:0] wr_hit;
  logic [Ports-1:0][ReqBits-1:0] wr_owner;
  logic [Ports-1:0] rd_orphan;
  logic [Ports-1:0] wr_orphan;
  logic [Ports-1:0] rd_issued;
  logic [Ports-1:0][BeatBits-1:0] rd_len;
  logic [Ports-1:0] rd_free;
  logic [Tags-1:0] full_mask;
  logic [Tags-1:0] ended_mask;

  // error completions, one engine per memory port
  logic [Ports-1:0][Tags-1:0] eng_wait;
  logic [Ports-1:0][Tags-1:0] eng_pick;
  logic [Ports-1:0] eng_valid;
  logic [Ports-1:0][TagBits-1:0] eng_tag;
  logic [Ports-1:0] eng_full;
  logic [Tags-1:0] at_len;
  logic [Ports-1:0] eng_write;
  logic [Ports-1:0][ReqBits-1:0] eng_owner;
  logic [Ports-1:0][SlotBits-1:0] eng_slot;
  logic [Ports-1:0][BeatBits-1:0] eng_beat;
  logic [Ports-1:0] eng_emit;
  logic [Tags-1:0] eng_step_mask;
  logic [Tags-1:0] eng_finish_mask;

  // tags freed after containment, one per cycle
  logic [Tags-1:0] rel_want;
  logic [Tags-1:0] rel_mask;
  logic [Tags-1:0] mark_fence;
  logic [Tags-1:0] mark_issue;
  logic [Tags-1:0] mark_drop;
  logic [Tags-1:0] mark_orphan;
  logic [Tags-1:0] mark_release;
  logic [Tags-1:0][BeatBits-1:0] mark_len;

  // output stage
  logic [Reqs-1:0][Ports-1:0] rob_valid_q;
  logic [Ports-1:0][SlotBits-1:0] rob_slot_q;
  logic [Ports-1:0][BeatBits-1:0] rob_beat_q;
  logic [Ports-1:0][DataBits-1:0] rob_data_q;
  logic [Ports-1:0][1:0] rob_resp_q;
  logic [Reqs-1:0][Ports-1:0] bresp_valid_q;
  logic [Ports-1:0][TagBits-1:0] bresp_tag_q;
  logic [Ports-1:0][1:0] bresp_resp_q;

  // timer scan
  logic [TagBits-1:0] scan_ptr_q;
  logic scan_valid_q;
  logic [TagBits-1:0] scan_tag_q;
  logic [TimeBits-1:0] scan_start_q;
  logic scan_fresh;
  logic [TimeBits-1:0] scan_stored;
  logic [TimeBits-1:0] scan_age;
  logic scan_hit;
  logic [MemPortBits-1:0] scan_port;
  logic [Tags-1:0] expire_mask;

  logic err_valid_q;
  crn_err_t err_q;

  // lowest set bit, with a prefix OR of log depth
  function automatic logic [Tags-1:0] lowest_first(input logic [Tags-1:0] want);
    logic [Tags-1:0] below;
    below = want << 1;
    for (int unsigned span = 1; span < Tags; span = span * 2) begin
      below = below | (below << span);
    end
    return want & ~below;
  endfunction

  // tag grants
  crn_tracker_grant #(
      .Cfg(Cfg)
  ) u_grant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .busy_i(busy_q),
      .req_i(tag_req),
      .freed_i(freed),
      .weight_i(sw_cfg_i.weight),
      .gnt_o(gnt),
      .tag_o(gnt_tag),
      .held_o(held),
      .wait_o(tag_wait_o)
  );

  // a fenced requester gets no tag
  assign tag_req = tag_req_i & ~req_fence_i & ~req_clear_i;
  assign tag_gnt_o = gnt;
  assign tag_id_o  = gnt_tag;

  always_comb begin
    gnt_mask = '0;
    for (int unsigned r = 0; r < Reqs; r++) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        if (gnt[r] && (gnt_tag[r] == TagBits'(t))) begin
          gnt_mask[t] = 1'b1;
        end
      end
    end
  end

  // response input stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      rd_id_q <= '0;
      rd_resp_q <= '0;
      rd_last_q <= '0;
      wr_valid_q <= '0;
      wr_id_q <= '0;
      wr_resp_q <= '0;
    end else begin
      rd_valid_q <= rd_valid_i & ~mem_fence_i;
      wr_valid_q <= wr_rsp_valid_i & ~mem_fence_i;
      for (int unsigned m = 0; m < Ports; m++) begin
        if (rd_valid_i[m]) begin
          rd_id_q[m]   <= rd_i[m].id;
          rd_resp_q[m] <= rd_i[m].resp;
          rd_last_q[m] <= rd_i[m].last;
        end
        if (wr_rsp_valid_i[m]) begin
          wr_id_q[m]   <= wr_rsp_i[m].id;
          wr_resp_q[m] <= wr_rsp_i[m].resp;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < Ports; m++) begin
      if (rd_valid_i[m]) begin
        rd_data_q[m] <= rd_i[m].data;
      end
    end
  end

  // a response counts only for a busy tag of its own kind and port
  always_comb begin
    for (int unsigned m = 0; m < Ports; m++) begin
      rd_tag[m]   = rd_id_q[m][TagBits-1:0];
      rd_hit[m]   = 1'b0;
      rd_owner[m] = '0;
      rd_slot[m]  = '0;
      rd_beat[m]  = '0;
      rd_orphan[m] = 1'b0;
      rd_issued[m] = 1'b0;
      rd_len[m] = '0;
      wr_tag[m]   = wr_id_q[m][TagBits-1:0];
      wr_hit[m]   = 1'b0;
      wr_owner[m] = '0;
      wr_orphan[m] = 1'b0;
      for (int unsigned t = 0; t < Tags; t++) begin
        if (rd_tag[m] == TagBits'(t)) begin
          rd_hit[m] = rd_valid_q[m] && (rd_id_q[m][MemIdBits-1-:IdHighBits] == '0) &&
              busy_q[t] && !write_q[t] && !done_q[t] && !release_now[t] &&
              !(issued_now[t] && ended_q[t]) && (port_q[t] == MemPortBits'(m));
          rd_owner[m] = owner_q[t];
          rd_orphan[m] = orphan_q[t];
          rd_issued[m] = issued_now[t];
          rd_len[m] = len_now[t];
          rd_slot[m] = slot_q[t];
          rd_beat[m] = beat_q[t];
        end
        if (wr_tag[m] == TagBits'(t)) begin
          wr_hit[m] = wr_valid_q[m] && (wr_id_q[m][MemIdBits-1-:IdHighBits] == '0) &&
              busy_q[t] && write_q[t] && !done_q[t] && !release_now[t] &&
              (port_q[t] == MemPortBits'(m));
          wr_owner[m] = owner_q[t];
          wr_orphan[m] = orphan_q[t];
        end
      end
    end
  end

  // A read frees its tag on the last beat, a write on its response. Once the bridge has reported
  // the burst's length, an early last leaves the tag busy and beats past the length are dropped,
  // so a memory that breaks RLAST cannot push beats into another burst's reorder slot.
  always_comb begin
    for (int unsigned m = 0; m < Ports; m++) begin
      rd_free[m] = rd_hit[m] && rd_last_q[m] && (!rd_issued[m] || (rd_beat[m] == rd_len[m]));
    end
  end

  always_comb begin
    free_mask = rel_mask;
    for (int unsigned r = 0; r < Reqs; r++) begin
      freed[r] = '0;
      for (int unsigned t = 0; t < Tags; t++) begin
        if (rel_mask[t] && (owner_q[t] == ReqBits'(r))) begin
          freed[r] = FreedBits'(1);
        end
      end
    end
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        if ((rd_free[m] && (rd_tag[m] == TagBits'(t))) ||
            (wr_hit[m] && (wr_tag[m] == TagBits'(t)))) begin
          free_mask[t] = 1'b1;
        end
      end
      for (int unsigned r = 0; r < Reqs; r++) begin
        freed[r] = freed[r] + FreedBits'(rd_free[m] && (rd_owner[m] == ReqBits'(r)))
            + FreedBits'(wr_hit[m] && (wr_owner[m] == ReqBits'(r)));
      end
    end
  end

  // tag table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      write_q <= '0;
      expired_q <= '0;
      owner_q <= '0;
      port_q <= '0;
      slot_q <= '0;
      beat_q <= '0;
      start_q <= '0;
    end else begin
      busy_q <= (busy_q & ~free_mask) | gnt_mask;
      expired_q <= (expired_q | expire_mask) & ~free_mask & ~gnt_mask;
      for (int unsigned r = 0; r < Reqs; r++) begin
        for (int unsigned t = 0; t < Tags; t++) begin
          if (gnt[r] && (gnt_tag[r] == TagBits'(t))) begin
            write_q[t] <= tag_write_i[r];
            owner_q[t] <= ReqBits'(r);
            port_q[t]  <= tag_port_i[r];
            slot_q[t]  <= tag_slot_i[r];
            beat_q[t]  <= '0;
          end
        end
      end
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned t = 0; t < Tags; t++) begin
          if (rd_hit[m] && (rd_tag[m] == TagBits'(t))) begin
            beat_q[t] <= rd_beat[m] + 1'b1;
          end
        end
      end
      for (int unsigned t = 0; t < Tags; t++) begin
        if (eng_step_mask[t]) begin
          beat_q[t] <= beat_q[t] + 1'b1;
        end
        if (report_any[t]) begin
          start_q[t] <= report_time_q;
        end
      end
    end
  end

  // report decode per memory port
  logic [Ports-1:0][Tags-1:0] report_hit;

  always_comb begin
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        report_hit[m][t] = issue_valid_i[m] && (issue_tag_i[m] == TagBits'(t));
      end
    end
  end

  // The bridges' burst reports are registered as they arrive, because they come at the end of
  // the scheduler's grant, and are taken into the tag table one cycle later. Every reader looks
  // through the reports of the last cycle, so the table behaves as if written on arrival. A
  // report is only for a busy tag, which cannot be granted, so a tag that is still busy was not
  // freed in the cycle of its report.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_hit_q  <= '0;
      report_drop_q <= '0;
      report_len_q  <= '0;
      report_time_q <= '0;
    end else begin
      report_hit_q  <= report_hit;
      report_drop_q <= issue_drop_i;
      report_len_q  <= issue_len_i;
      report_time_q <= now_q;
    end
  end

  // A dropped burst is never timed, so its start time may be written too. The drop flag then
  // stays off the start time's write enable.
  always_comb begin
    report_any = '0;
    for (int unsigned m = 0; m < Ports; m++) begin
      report_any |= report_hit_q[m];
    end
  end

  always_comb begin
    mark_issue = '0;
    mark_drop  = '0;
    mark_len   = '0;
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        if (report_hit_q[m][t]) begin
          mark_issue[t] = busy_q[t] && !report_drop_q[m];
          mark_drop[t]  = busy_q[t] && report_drop_q[m];
          mark_len[t]   = report_len_q[m];
        end
      end
    end
    for (int unsigned t = 0; t < Tags; t++) begin
      issued_now[t] = issued_q[t] || mark_issue[t];
      len_now[t] = (mark_issue[t] || mark_drop[t]) ? mark_len[t] : len_q[t];
      errpend_now[t] = errpend_q[t] || (mark_drop[t] && !orphan_q[t]);
      release_now[t] = release_q[t] || mark_drop[t];
    end
  end

  // Containment marks. A fence marks the issued tags of its port for an error completion, a
  // bridge's drop report marks one tag, and a requester fence orphans the requester's tags.
  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      mark_orphan[t] = busy_q[t] && !free_mask[t] && req_fence_pad[owner_q[t]];
      mark_fence[t] = busy_q[t] && !free_mask[t] && issued_now[t] && !done_q[t] &&
          !errpend_now[t] && mem_fence_i[port_q[t]];
      mark_release[t] = busy_q[t] && !free_mask[t] &&
          ((mem_clear_i[port_q[t]] && issued_now[t]) ||
           (req_clear_pad[owner_q[t]] && !issued_now[t]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      len_q <= '0;
      errpend_q <= '0;
      done_q <= '0;
      orphan_q <= '0;
      release_q <= '0;
      full_q <= '0;
      ended_q <= '0;
    end else begin
      len_q <= len_now;
      for (int unsigned t = 0; t < Tags; t++) begin
        if (gnt_mask[t] || free_mask[t]) begin
          issued_q[t] <= 1'b0;
          errpend_q[t] <= 1'b0;
          done_q[t] <= 1'b0;
          orphan_q[t] <= 1'b0;
          release_q[t] <= 1'b0;
          full_q[t] <= 1'b0;
          ended_q[t] <= 1'b0;
        end else begin
          if (full_mask[t]) begin
            full_q[t] <= 1'b1;
          end
          if (full_mask[t] || ended_mask[t]) begin
            ended_q[t] <= 1'b1;
          end
          issued_q[t] <= issued_now[t];
          if (mark_orphan[t]) begin
            orphan_q[t] <= 1'b1;
          end
          // an orphaned tag owes no completion, so it never holds back its port's quiet
          if (eng_finish_mask[t] || (mark_orphan[t] && errpend_now[t]) ||
              (mark_fence[t] && (orphan_q[t] || mark_orphan[t]))) begin
            errpend_q[t] <= 1'b0;
            done_q[t] <= 1'b1;
          end else if (mark_fence[t]) begin
            errpend_q[t] <= 1'b1;
          end else begin
            errpend_q[t] <= errpend_now[t];
          end
          release_q[t] <= release_now[t] || mark_release[t];
        end
      end
    end
  end

  // Each port completes its waiting tags lowest first. A lookup of the port's own responses
  // has the output stage first, which only happens once the fence has fallen. The pick is kept
  // one-hot and each tag works out its own step and finish, because encoding the tag and reading
  // the table back through it does not fit in the cycle after a drop report.
  always_comb begin
    eng_step_mask = '0;
    eng_finish_mask = '0;
    for (int unsigned t = 0; t < Tags; t++) begin
      at_len[t] = beat_q[t] == len_now[t];
    end
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        eng_wait[m][t] = errpend_now[t] && (port_q[t] == MemPortBits'(m));
      end
      eng_pick[m] = lowest_first(eng_wait[m]);
      eng_valid[m] = |eng_wait[m];
      eng_tag[m] = '0;
      eng_write[m] = 1'b0;
      eng_full[m] = 1'b0;
      eng_owner[m] = '0;
      eng_slot[m] = '0;
      eng_beat[m] = '0;
      for (int unsigned t = 0; t < Tags; t++) begin
        eng_tag[m] |= {TagBits{eng_pick[m][t]}} & TagBits'(t);
        eng_write[m] |= eng_pick[m][t] && write_q[t];
        eng_full[m] |= eng_pick[m][t] && full_q[t];
        eng_owner[m] |= {ReqBits{eng_pick[m][t]}} & owner_q[t];
        eng_slot[m] |= {SlotBits{eng_pick[m][t]}} & slot_q[t];
        eng_beat[m] |= {BeatBits{eng_pick[m][t]}} & beat_q[t];
      end
      eng_emit[m] = eng_valid[m] && (eng_write[m] ? !wr_hit[m] : (!rd_hit[m] && !eng_full[m]));
      for (int unsigned t = 0; t < Tags; t++) begin
        if (eng_pick[m][t]) begin
          eng_step_mask[t] = !write_q[t] && !rd_hit[m] && !full_q[t];
          eng_finish_mask[t] = write_q[t] ? !wr_hit[m] :
              (!rd_hit[m] && (full_q[t] || at_len[t]));
        end
      end
    end
  end

  // The beat at the burst's length has been delivered, or the memory has ended the burst with an
  // early last. Later beats of an ended burst are dropped, as the protocol checker reports them.
  always_comb begin
    full_mask = eng_step_mask & at_len;
    ended_mask = '0;
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        if (rd_hit[m] && rd_issued[m] && rd_last_q[m] && (rd_tag[m] == TagBits'(t))) begin
          ended_mask[t] = 1'b1;
        end
        if (rd_hit[m] && rd_issued[m] && (rd_beat[m] == rd_len[m]) && (rd_tag[m] == TagBits'(t))) begin
          full_mask[t] = 1'b1;
        end
      end
    end
  end

  // release, lowest tag first
  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      rel_want[t] = release_now[t] && busy_q[t] && !errpend_now[t];
    end
    rel_mask = lowest_first(rel_want);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_fence_q <= '0;
      req_fence_q <= '0;
    end else begin
      mem_fence_q <= mem_fence_i;
      req_fence_q <= req_fence_i;
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < Ports; m++) begin
      mem_quiet_o[m] = mem_fence_q[m];
      for (int unsigned t = 0; t < Tags; t++) begin
        if (errpend_now[t] && issued_now[t] && (port_q[t] == MemPortBits'(m))) begin
          mem_quiet_o[m] = 1'b0;
        end
      end
    end
  end

  assign req_quiet_o = req_fence_q;

  // output stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_valid_q <= '0;
      rob_slot_q <= '0;
      rob_beat_q <= '0;
      rob_resp_q <= '0;
      bresp_valid_q <= '0;
      bresp_tag_q <= '0;
      bresp_resp_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned r = 0; r < Reqs; r++) begin
          rob_valid_q[r][m] <= (rd_hit[m] && !rd_orphan[m] && (rd_owner[m] == ReqBits'(r))) ||
              (eng_emit[m] && !eng_write[m] && (eng_owner[m] == ReqBits'(r)));
          bresp_valid_q[r][m] <= (wr_hit[m] && !wr_orphan[m] && (wr_owner[m] == ReqBits'(r))) ||
              (eng_emit[m] && eng_write[m] && (eng_owner[m] == ReqBits'(r)));
        end
        if (rd_hit[m]) begin
          rob_slot_q[m] <= rd_slot[m];
          rob_beat_q[m] <= rd_beat[m];
          rob_resp_q[m] <= rd_resp_q[m];
        end else if (eng_emit[m] && !eng_write[m]) begin
          rob_slot_q[m] <= eng_slot[m];
          rob_beat_q[m] <= eng_beat[m];
          rob_resp_q[m] <= RespSlverr;
        end
        if (wr_hit[m]) begin
          bresp_tag_q[m]  <= wr_tag[m];
          bresp_resp_q[m] <= wr_resp_q[m];
        end else if (eng_emit[m] && eng_write[m]) begin
          bresp_tag_q[m]  <= eng_tag[m];
          bresp_resp_q[m] <= RespSlverr;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < Ports; m++) begin
      if (rd_hit[m]) begin
        rob_data_q[m] <= rd_data_q[m];
      end else if (eng_emit[m] && !eng_write[m]) begin
        rob_data_q[m] <= '0;
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      for (int unsigned m = 0; m < Ports; m++) begin
        rob_valid_o[r][m]   = rob_valid_q[r][m] && !req_fence_i[r] && !req_clear_i[r];
        rob_slot_o[r][m]    = rob_slot_q[m];
        rob_beat_o[r][m]    = rob_beat_q[m];
        rob_data_o[r][m]    = rob_data_q[m];
        rob_resp_o[r][m]    = rob_resp_q[m];
        bresp_valid_o[r][m] = bresp_valid_q[r][m] && !req_fence_i[r] && !req_clear_i[r];
        bresp_tag_o[r][m]   = bresp_tag_q[m];
        bresp_resp_o[r][m]  = bresp_resp_q[m];
      end
    end
  end

  // Tag timers share one time base. A scan pointer visits one tag a cycle and
  // compares its age with the limit, so an expiry is seen within one pass. A tag is timed from
  // the cycle of its bridge's issue report, because a burst still queued for its port owes the
  // memory nothing yet. The start time of a report taken into the table in the cycle of the read
  // is not stored yet, so the read takes it from the report.
  always_comb begin
    scan_fresh  = 1'b0;
    scan_stored = '0;
    for (int unsigned t = 0; t < Tags; t++) begin
      if (scan_ptr_q == TagBits'(t)) begin
        scan_fresh  = report_any[t];
        scan_stored = start_q[t];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      scan_ptr_q <= '0;
      scan_valid_q <= 1'b0;
      scan_tag_q <= '0;
      scan_start_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      scan_ptr_q <= (scan_ptr_q == TagBits'(Tags - 1)) ? '0 : scan_ptr_q + 1'b1;
      scan_valid_q <= 1'b0;
      scan_tag_q <= scan_ptr_q;
      for (int unsigned t = 0; t < Tags; t++) begin
        if (scan_ptr_q == TagBits'(t)) begin
          scan_valid_q <= busy_q[t] && issued_now[t] && !expired_q[t] && !errpend_now[t] &&
              !done_q[t];
        end
      end
      scan_start_q <= scan_fresh ? report_time_q : scan_stored;
    end
  end

  always_comb begin
    scan_port = '0;
    for (int unsigned t = 0; t < Tags; t++) begin
      if (scan_tag_q == TagBits'(t)) begin
        scan_port = port_q[t];
      end
    end
  end

  // A tag still busy one cycle after it was read cannot have been freed and
  // granted again in between, so the stored start time still belongs to it.
  assign scan_age = now_q - scan_start_q;

  always_comb begin
    scan_hit = scan_valid_q && (sw_cfg_i.mem_timeout != '0) &&
        (scan_age >= TimeBits'(sw_cfg_i.mem_timeout));
    for (int unsigned t = 0; t < Tags; t++) begin
      if (scan_tag_q == TagBits'(t)) begin
        scan_hit = scan_hit && busy_q[t];
      end
    end
    expire_mask = '0;
    for (int unsigned t = 0; t < Tags; t++) begin
      expire_mask[t] = scan_hit && (scan_tag_q == TagBits'(t));
    end
  end

  // module request tags
  crn_tracker_mod #(
      .Cfg      (Cfg),
      .LimitBits($bits(sw_cfg_i.mod_timeout))
  ) u_mod (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .open_i       (mod_open_i),
      .tag_o        (mod_tag_o),
      .ready_o      (mod_ready_o),
      .close_i      (mod_close_i),
      .close_tag_i  (mod_close_tag_i),
      .timeout_o    (mod_timeout_o),
      .timeout_tag_o(mod_timeout_tag_o),
      .limit_i      (sw_cfg_i.mod_timeout)
  );

  // error report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= scan_hit;
      if (scan_hit) begin
        err_q.cause <= ErrMemTimeout;
        err_q.port  <= PortMem0 + PortIdBits'(scan_port);
        err_q.info  <= ErrInfoBits'(scan_tag_q);
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign tag_busy_o = busy_q;

  // crn_regs reports module timeouts with the port it keeps itself
  logic unused_inputs;
  assign unused_inputs = ^{sw_cfg_i, mod_port_i};
  assign tag_owner_o   = owner_q;

`ifndef SYNTHESIS
  logic [Reqs-1:0][HeldBits-1:0] held_count;
  logic [Tags-1:0] report_in;

  always_comb begin
    held_count = '0;
    for (int unsigned t = 0; t < Tags; t++) begin
      if (busy_q[t]) begin
        held_count[owner_q[t]] = held_count[owner_q[t]] + 1'b1;
      end
    end
  end

  always_comb begin
    report_in = '0;
    for (int unsigned m = 0; m < Ports; m++) begin
      report_in |= report_hit[m];
    end
  end

  held_matches_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_count == held);
  expired_only_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (expired_q & ~busy_q) == '0);
  grant_only_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~tag_req_i) == '0);
  free_only_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_mask & ~busy_q) == '0);
  grant_not_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_mask & busy_q) == '0);

  for (genvar r = 0; r < Reqs; r++) begin : gen_req_checks
    request_held_until_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni || req_fence_i[r] || req_clear_i[r])
        tag_req_i[r] && !gnt[r] |=> tag_req_i[r] && $stable(
        {tag_write_i[r], tag_port_i[r], tag_slot_i[r]}
    ));
  end

  for (genvar m = 0; m < Ports; m++) begin : gen_port_checks
    logic [Reqs-1:0] beat_owner;
    logic [Reqs-1:0] bresp_owner;
    for (genvar r = 0; r < Reqs; r++) begin : gen_owner
      assign beat_owner[r]  = rob_valid_q[r][m];
      assign bresp_owner[r] = bresp_valid_q[r][m];
    end
    one_owner_per_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(beat_owner));
    one_owner_per_response :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bresp_owner));
  end

  // containment
  error_completion_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (errpend_now & ~busy_q) == '0);
  release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (release_now & ~busy_q) == '0);
  done_issued_or_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (done_q & ~issued_now & ~release_now) == '0);
  issue_of_busy_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (report_in & ~busy_q) == '0);
  issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (report_in & (issued_now | release_now)) == '0);
  orphan_owes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (errpend_now & orphan_q) == '0);
  for (genvar t = 0; t < Tags; t++) begin : gen_tag_checks
    quiet_never_waits_on_fenced_requester :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        errpend_now[t] |-> !req_fence_q[owner_q[t]]);
    issued_tag_timed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (scan_ptr_q == TagBits'(t)) && busy_q[t] && issued_now[t] && !errpend_now[t] && !done_q[t] &&
        !expired_q[t] |=> scan_valid_q);
    queued_tag_not_timed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (scan_ptr_q == TagBits'(t)) && !issued_now[t] |=> !scan_valid_q);
  end
  for (genvar r = 0; r < Reqs; r++) begin : gen_fence_checks
    nothing_to_fenced_requester :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_fence_i[r] || req_clear_i[r] |-> (rob_valid_o[r] == '0) && (bresp_valid_o[r] == '0) &&
        !tag_gnt_o[r]);
  end
  for (genvar m = 0; m < Ports; m++) begin : gen_mem_fence_checks
    nothing_looked_up_while_fenced :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mem_fence_i[m] && $past(mem_fence_i[m]) |-> !rd_hit[m] && !wr_hit[m]);
    error_beat_within_burst :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        eng_emit[m] && !eng_write[m] |-> !full_q[eng_tag[m]]);
  end

  inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {tag_req_i, rd_valid_i, wr_rsp_valid_i, mod_open_i, mod_close_i}
  ));
`endif

endmodule
