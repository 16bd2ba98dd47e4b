module crn_tracker_tags_prop #(
    parameter int unsigned Tags = 4,
    parameter int unsigned Reqs = 2,
    parameter int unsigned Ports = 2,
    localparam int unsigned BeatBits = crn_pkg::BurstLenBits,
    localparam int unsigned TagBits = crn_pkg::TagBits,
    localparam int unsigned MemIdBits = crn_pkg::MemIdBits,
    localparam int unsigned PortBits = crn_pkg::MemPortBits
) (
    input logic clk_i,

    input logic [ Reqs-1:0]                req_new_i,
    input logic [ Reqs-1:0]                req_write_i,
    input logic [ Reqs-1:0][ PortBits-1:0] req_port_i,
    input logic [Ports-1:0]                rd_valid_i,
    input logic [Ports-1:0][MemIdBits-1:0] rd_id_i,
    input logic [Ports-1:0]                rd_last_i,
    input logic [Ports-1:0][          1:0] rd_resp_i,
    input logic [Ports-1:0]                wr_valid_i,
    input logic [Ports-1:0][MemIdBits-1:0] wr_id_i,
    input logic [Ports-1:0][          1:0] wr_resp_i,
    input logic [Ports-1:0]                issue_i,
    input logic [Ports-1:0][  TagBits-1:0] issue_tag_i,
    input logic [Ports-1:0][ BeatBits-1:0] issue_len_i,
    input logic [Ports-1:0]                issue_drop_i,
    input logic [Ports-1:0]                mem_step_i,
    input logic [ Reqs-1:0]                req_step_i
);

  import crn_pkg::*;

  function automatic crn_cfg_t harness_cfg();
    crn_cfg_t cfg;
    cfg = CrnCfgReduced;
    cfg.mem_tags = Tags;
    cfg.req_ports = Reqs;
    cfg.mem_ports = Ports;
    cfg.req_max_tags = Tags;
    return cfg;
  endfunction

  localparam crn_cfg_t Cfg = harness_cfg();
  localparam int unsigned SlotBits = crn_slot_bits(Cfg);
  localparam int unsigned TagAw = $clog2(Tags);
  localparam int unsigned ReqIdxBits = $clog2(Reqs);

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Switch settings: equal weights, and the memory and module timers off. A timeout only reports
  // a tag, which stays busy and owned, so the timers take no part in ownership.
  crn_sw_cfg_t sw_cfg;

  always_comb begin
    sw_cfg = '0;
    for (int unsigned r = 0; r < 3; r++) begin
      sw_cfg.weight[r] = 8'd1;
    end
  end

  // Containment of each memory port and requester in the order fence, clear, bring-up. The clear
  // starts only once the tracker reports the port quiet.
  logic [Ports-1:0] mem_fence_q;
  logic [Ports-1:0] mem_clear_q;
  logic [ Reqs-1:0] req_fence_q;
  logic [ Reqs-1:0] req_clear_q;
  logic [Ports-1:0] mem_quiet;
  logic [ Reqs-1:0] req_quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_fence_q <= '0;
      mem_clear_q <= '0;
      req_fence_q <= '0;
      req_clear_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Ports; m++) begin
        if (mem_step_i[m]) begin
          if (!mem_fence_q[m]) begin
            mem_fence_q[m] <= 1'b1;
          end else if (!mem_clear_q[m]) begin
            mem_clear_q[m] <= mem_quiet[m];
          end else begin
            mem_fence_q[m] <= 1'b0;
            mem_clear_q[m] <= 1'b0;
          end
        end
      end
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (req_step_i[r]) begin
          if (!req_fence_q[r]) begin
            req_fence_q[r] <= 1'b1;
          end else if (!req_clear_q[r]) begin
            req_clear_q[r] <= req_quiet[r];
          end else begin
            req_fence_q[r] <= 1'b0;
            req_clear_q[r] <= 1'b0;
          end
        end
      end
    end
  end

  // Requests stay up with their fields until granted. Each request names the requester's own
  // count of its grants as its slot, so the slots of its open bursts differ.
  logic [Reqs-1:0] req_q;
  logic [Reqs-1:0] req_write_q;
  logic [Reqs-1:0][PortBits-1:0] req_port_q;
  logic [Reqs-1:0][SlotBits-1:0] req_slot_q;
  logic [Reqs-1:0] gnt;
  logic [Reqs-1:0][TagBits-1:0] gnt_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      req_write_q <= '0;
      req_port_q <= '0;
      req_slot_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (gnt[r]) begin
          req_slot_q[r] <= req_slot_q[r] + 1'b1;
        end
        if (!req_q[r] || gnt[r]) begin
          req_q[r] <= req_new_i[r];
          req_write_q[r] <= req_write_i[r];
          req_port_q[r] <= (32'(req_port_i[r]) < Ports) ? req_port_i[r] : '0;
        end
      end
    end
  end

  // Burst reports of the memory bridges: once for each grant of a busy tag, on its own port, and
  // none once the owner or the port has been cleared.
  logic [Tags-1:0] busy;
  logic [Tags-1:0][PortBits-1:0] tag_port_q;
  logic [Tags-1:0][ReqIdxBits-1:0] tag_owner_q;
  logic [Tags-1:0] tag_issued_q;
  logic [Ports-1:0] issue;

  always_comb begin
    for (int unsigned m = 0; m < Ports; m++) begin
      issue[m] = issue_i[m] && (32'(issue_tag_i[m]) < Tags) && busy[issue_tag_i[m][TagAw-1:0]] &&
          !tag_issued_q[issue_tag_i[m][TagAw-1:0]] &&
          (tag_port_q[issue_tag_i[m][TagAw-1:0]] == PortBits'(m));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_port_q   <= '0;
      tag_owner_q  <= '0;
      tag_issued_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Ports; m++) begin
        if (issue[m]) begin
          tag_issued_q[issue_tag_i[m][TagAw-1:0]] <= 1'b1;
        end
      end
      for (int unsigned t = 0; t < Tags; t++) begin
        if (mem_clear_q[tag_port_q[t]] || req_clear_q[tag_owner_q[t]]) begin
          tag_issued_q[t] <= 1'b1;
        end
      end
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (gnt[r] && (32'(gnt_tag[r]) < Tags)) begin
          tag_port_q[gnt_tag[r][TagAw-1:0]]   <= req_port_q[r];
          tag_owner_q[gnt_tag[r][TagAw-1:0]]  <= ReqIdxBits'(r);
          tag_issued_q[gnt_tag[r][TagAw-1:0]] <= 1'b0;
        end
      end
    end
  end

  crn_mem_r_t [Ports-1:0] rd;
  crn_mem_b_t [Ports-1:0] wr_rsp;

  always_comb begin
    for (int unsigned m = 0; m < Ports; m++) begin
      rd[m] = '0;
      rd[m].id = rd_id_i[m];
      rd[m].resp = rd_resp_i[m];
      rd[m].last = rd_last_i[m];
      wr_rsp[m].id = wr_id_i[m];
      wr_rsp[m].resp = wr_resp_i[m];
    end
  end

  logic [Reqs-1:0][Ports-1:0] rob_valid;
  logic [Reqs-1:0][Ports-1:0][SlotBits-1:0] rob_slot;
  logic [Reqs-1:0][Ports-1:0] bresp_valid;
  logic [Reqs-1:0][Ports-1:0][TagBits-1:0] bresp_tag;
  logic [Reqs-1:0][Ports-1:0][1:0] bresp_resp;

  crn_tracker #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tag_req_i        (req_q),
      .tag_write_i      (req_write_q),
      .tag_port_i       (req_port_q),
      .tag_slot_i       (req_slot_q),
      .tag_gnt_o        (gnt),
      .tag_id_o         (gnt_tag),
      .tag_wait_o       (),
      .rd_valid_i       (rd_valid_i),
      .rd_i             (rd),
      .rob_valid_o      (rob_valid),
      .rob_slot_o       (rob_slot),
      .rob_beat_o       (),
      .rob_data_o       (),
      .rob_resp_o       (),
      .wr_rsp_valid_i   (wr_valid_i),
      .wr_rsp_i         (wr_rsp),
      .bresp_valid_o    (bresp_valid),
      .bresp_tag_o      (bresp_tag),
      .bresp_resp_o     (bresp_resp),
      .mod_open_i       (1'b0),
      .mod_port_i       ('0),
      .mod_tag_o        (),
      .mod_ready_o      (),
      .mod_close_i      (1'b0),
      .mod_close_tag_i  ('0),
      .mod_timeout_o    (),
      .mod_timeout_tag_o(),
      .issue_valid_i    (issue),
      .issue_tag_i      (issue_tag_i),
      .issue_len_i      (issue_len_i),
      .issue_drop_i     (issue_drop_i),
      .mem_fence_i      (mem_fence_q),
      .mem_clear_i      (mem_clear_q),
      .mem_quiet_o      (mem_quiet),
      .req_fence_i      (req_fence_q),
      .req_clear_i      (req_clear_q),
      .req_quiet_o      (req_quiet),
      .tag_busy_o       (busy),
      .tag_owner_o      (),
      .err_valid_o      (),
      .err_o            (),
      .sw_cfg_i         (sw_cfg)
  );

  // The watched tag is the free initial value of a register that never changes. A testbench
  // sets it at the start.
  logic [TagAw-1:0] watched;

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    watched <= watched;
  end
`endif

  // the watched tag's burst as the harness saw it granted
  logic [Reqs-1:0] watched_gnt;
  logic granted;
  logic [1:0] grant_count;
  logic granted_q;
  logic owned_q;
  logic [ReqIdxBits-1:0] owner_q;
  logic [ReqIdxBits-1:0] owner_next;
  logic write_q;
  logic [PortBits-1:0] port_q;
  logic [SlotBits-1:0] slot_q;
  logic contained_q;
  logic completed_q;
  logic [Reqs-1:0][Ports-1:0] write_done;
  logic [Reqs-1:0][Ports-1:0] read_beat;
  logic write_done_own;
  logic write_done_other;
  logic read_beat_own;
  logic contained_now;
  logic freed;

  always_comb begin
    grant_count = '0;
    owner_next  = '0;
    for (int unsigned r = 0; r < Reqs; r++) begin
      watched_gnt[r] = gnt[r] && (gnt_tag[r] == TagBits'(watched));
      grant_count = grant_count + 2'(watched_gnt[r]);
      if (watched_gnt[r]) begin
        owner_next = ReqIdxBits'(r);
      end
    end
    granted = (grant_count != '0);

    write_done_own = 1'b0;
    write_done_other = 1'b0;
    read_beat_own = 1'b0;
    for (int unsigned r = 0; r < Reqs; r++) begin
      for (int unsigned m = 0; m < Ports; m++) begin
        write_done[r][m] = bresp_valid[r][m] && (bresp_tag[r][m] == TagBits'(watched));
        read_beat[r][m]  = rob_valid[r][m] && (rob_slot[r][m] == slot_q);
        if (write_done[r][m]) begin
          if ((r == 32'(owner_q)) && (m == 32'(port_q))) begin
            write_done_own = 1'b1;
          end else begin
            write_done_other = 1'b1;
          end
        end
        if (read_beat[r][m] && (r == 32'(owner_q)) && (m == 32'(port_q))) begin
          read_beat_own = 1'b1;
        end
      end
    end

    // the owner or the port in containment, or the burst dropped by its bridge
    contained_now = req_fence_q[owner_q] || req_clear_q[owner_q] || mem_fence_q[port_q] ||
        mem_clear_q[port_q];
    for (int unsigned m = 0; m < Ports; m++) begin
      if (issue[m] && issue_drop_i[m] && (issue_tag_i[m] == TagBits'(watched))) begin
        contained_now = 1'b1;
      end
    end

    freed = owned_q && !busy[watched];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
      owned_q <= 1'b0;
      owner_q <= '0;
      write_q <= 1'b0;
      port_q <= '0;
      slot_q <= '0;
      contained_q <= 1'b0;
      completed_q <= 1'b0;
    end else begin
      granted_q <= granted;
      if (freed) begin
        owned_q <= 1'b0;
      end
      if (owned_q && !freed) begin
        contained_q <= contained_q || contained_now;
        completed_q <= completed_q || write_done_own;
      end
      if (granted) begin
        owned_q <= 1'b1;
        owner_q <= owner_next;
        write_q <= req_write_q[owner_next];
        port_q <= req_port_q[owner_next];
        slot_q <= req_slot_q[owner_next];
        contained_q <= 1'b0;
        completed_q <= 1'b0;
      end
    end
  end

  // Checks on the watched tag: granted to one burst at a time, busy from the cycle after its grant
  // until it is freed, freed only with its completion or by containment, and one completion, to
  // its owner, for each grant of a write.
  logic one_owner;
  logic busy_as_granted;
  logic freed_with_cause;
  logic write_done_once;

  assign one_owner = !granted || ((grant_count == 2'd1) && !busy[watched]);
  assign busy_as_granted = (owned_q || !busy[watched]) && (!granted_q || busy[watched]);
  assign freed_with_cause = !freed || contained_q || contained_now ||
      (write_q ? write_done_own : read_beat_own);
  assign write_done_once = !(write_done_own || write_done_other) ||
      (owned_q && write_q && !write_done_other && !completed_q);

`ifdef FORMAL
  always_comb begin
    assume (32'(watched) < Tags);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (one_owner);
      assert (busy_as_granted);
      assert (freed_with_cause);
      assert (write_done_once);
    end
  end
`else
  tag_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_owner);
  tag_busy_as_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_as_granted);
  tag_freed_with_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) freed_with_cause);
  tag_write_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_done_once);
`endif

endmodule
