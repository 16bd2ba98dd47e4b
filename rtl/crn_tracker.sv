module crn_tracker
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    parameter type mem_r_t = crn_mem_r_t,
    parameter type mem_b_t = crn_mem_b_t,
    localparam int unsigned Tags = Cfg.mem_tags,
    localparam int unsigned Reqs = Cfg.req_ports,
    localparam int unsigned Ports = Cfg.mem_ports,
    localparam int unsigned SlotBits = 5,
    localparam int unsigned BeatBits = BurstLenBits,
    localparam int unsigned ModTagBits = 2,
    localparam int unsigned ModPortBits = 3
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
    input  logic [ModPortBits-1:0] mod_port_i,
    output logic [ ModTagBits-1:0] mod_tag_o,
    output logic                   mod_ready_o,
    input  logic                   mod_close_i,
    input  logic [ ModTagBits-1:0] mod_close_tag_i,
    output logic                   mod_timeout_o,
    output logic [ ModTagBits-1:0] mod_timeout_tag_o,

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
  logic [Tags-1:0][MemPortBits-1:0] port_q;
  logic [Tags-1:0][SlotBits-1:0] slot_q;
  logic [Tags-1:0][BeatBits-1:0] beat_q;
  logic [Tags-1:0][TimeBits-1:0] start_q;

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
  logic [TimeBits-1:0] scan_age;
  logic scan_hit;
  logic [MemPortBits-1:0] scan_port;
  logic [Tags-1:0] expire_mask;

  logic err_valid_q;
  crn_err_t err_q;

  // tag grants
  crn_tracker_grant #(
      .Cfg(Cfg)
  ) u_grant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .busy_i(busy_q),
      .req_i(tag_req_i),
      .freed_i(freed),
      .weight_i(sw_cfg_i.weight),
      .gnt_o(gnt),
      .tag_o(gnt_tag),
      .held_o(held),
      .wait_o(tag_wait_o)
  );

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
      rd_valid_q <= rd_valid_i;
      wr_valid_q <= wr_rsp_valid_i;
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
      wr_tag[m]   = wr_id_q[m][TagBits-1:0];
      wr_hit[m]   = 1'b0;
      wr_owner[m] = '0;
      for (int unsigned t = 0; t < Tags; t++) begin
        if (rd_tag[m] == TagBits'(t)) begin
          rd_hit[m] = rd_valid_q[m] && (rd_id_q[m][MemIdBits-1-:IdHighBits] == '0) &&
              busy_q[t] && !write_q[t] && (port_q[t] == MemPortBits'(m));
          rd_owner[m] = owner_q[t];
          rd_slot[m] = slot_q[t];
          rd_beat[m] = beat_q[t];
        end
        if (wr_tag[m] == TagBits'(t)) begin
          wr_hit[m] = wr_valid_q[m] && (wr_id_q[m][MemIdBits-1-:IdHighBits] == '0) &&
              busy_q[t] && write_q[t] && (port_q[t] == MemPortBits'(m));
          wr_owner[m] = owner_q[t];
        end
      end
    end
  end

  // a read frees its tag on the last beat, a write on its response
  always_comb begin
    free_mask = '0;
    freed = '0;
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        if ((rd_hit[m] && rd_last_q[m] && (rd_tag[m] == TagBits'(t))) ||
            (wr_hit[m] && (wr_tag[m] == TagBits'(t)))) begin
          free_mask[t] = 1'b1;
        end
      end
      for (int unsigned r = 0; r < Reqs; r++) begin
        freed[r] = freed[r] + FreedBits'(rd_hit[m] && rd_last_q[m] && (rd_owner[m] == ReqBits'(r)))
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
            start_q[t] <= now_q;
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
    end
  end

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
          rob_valid_q[r][m]   <= rd_hit[m] && (rd_owner[m] == ReqBits'(r));
          bresp_valid_q[r][m] <= wr_hit[m] && (wr_owner[m] == ReqBits'(r));
        end
        if (rd_hit[m]) begin
          rob_slot_q[m] <= rd_slot[m];
          rob_beat_q[m] <= rd_beat[m];
          rob_resp_q[m] <= rd_resp_q[m];
        end
        if (wr_hit[m]) begin
          bresp_tag_q[m]  <= wr_tag[m];
          bresp_resp_q[m] <= wr_resp_q[m];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < Ports; m++) begin
      if (rd_hit[m]) begin
        rob_data_q[m] <= rd_data_q[m];
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      for (int unsigned m = 0; m < Ports; m++) begin
        rob_valid_o[r][m]   = rob_valid_q[r][m];
        rob_slot_o[r][m]    = rob_slot_q[m];
        rob_beat_o[r][m]    = rob_beat_q[m];
        rob_data_o[r][m]    = rob_data_q[m];
        rob_resp_o[r][m]    = rob_resp_q[m];
        bresp_valid_o[r][m] = bresp_valid_q[r][m];
        bresp_tag_o[r][m]   = bresp_tag_q[m];
        bresp_resp_o[r][m]  = bresp_resp_q[m];
      end
    end
  end

  // Tag timers share one time base. A scan pointer visits one tag a cycle and
  // compares its age with the limit, so an expiry is seen within one pass.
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
          scan_valid_q <= busy_q[t] && !expired_q[t];
          scan_start_q <= start_q[t];
        end
      end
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
      .Cfg       (Cfg),
      .ModTagBits(ModTagBits),
      .LimitBits ($bits(sw_cfg_i.mod_timeout))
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

  always_comb begin
    held_count = '0;
    for (int unsigned t = 0; t < Tags; t++) begin
      if (busy_q[t]) begin
        held_count[owner_q[t]] = held_count[owner_q[t]] + 1'b1;
      end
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
    assert property (@(posedge clk_i) disable iff (!rst_ni)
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

  inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {tag_req_i, rd_valid_i, wr_rsp_valid_i, mod_open_i, mod_close_i}
  ));
`endif

endmodule
