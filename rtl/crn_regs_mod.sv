module crn_regs_mod
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    parameter int unsigned SlotBits = 3,
    localparam int unsigned Acq = Cfg.acq_ports,
    localparam int unsigned Tags = Cfg.mod_tags,
    localparam int unsigned ModPortBits = StreamBits,
    localparam int unsigned WordBits = LiteDataBits
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                       open_i,
    input  logic [     ModTagBits-1:0] open_tag_i,
    input  logic                       open_write_i,
    input  logic [    ModPortBits-1:0] open_port_i,
    input  logic [ModRegIndexBits-1:0] open_index_i,
    input  logic [       WordBits-1:0] open_data_i,
    input  logic [       SlotBits-1:0] open_slot_i,
    output logic                       room_o,

    output logic         host_req_valid_o,
    output crn_ctl_msg_t host_req_msg_o,
    input  logic         host_req_ready_i,

    input logic         host_rsp_valid_i,
    // every response comes to the host, its destination is not checked
    // verilator lint_off UNUSEDSIGNAL
    input crn_ctl_msg_t host_rsp_msg_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic                  mod_close_o,
    output logic [ModTagBits-1:0] mod_close_tag_o,
    input  logic                  mod_timeout_i,
    input  logic [ModTagBits-1:0] mod_timeout_tag_i,

    input  logic [Acq-1:0] fence_i,
    output logic [Acq-1:0] quiet_o,

    output logic [Tags-1:0]               end_o,
    output logic [Tags-1:0]               end_write_o,
    output logic [Tags-1:0][SlotBits-1:0] end_slot_o,
    output logic [Tags-1:0][         1:0] end_resp_o,
    output logic [Tags-1:0][WordBits-1:0] end_data_o,

    output logic     err_valid_o,
    output crn_err_t err_o
);

  localparam int unsigned SerialBits = MsgTagBits - ModTagBits;
  localparam int unsigned QueueBits = (Tags > 1) ? $clog2(Tags) : 1;
  localparam int unsigned CountBits = $clog2(Tags + 1);
  localparam int unsigned Modules = 2 ** ModPortBits;
  localparam int unsigned TagIndexBits = (Tags > 1) ? $clog2(Tags) : 1;

  typedef struct packed {
    logic [ModTagBits-1:0] tag;
    logic [SerialBits-1:0] serial;
  } entry_t;

  // one access per module tag
  logic [Tags-1:0] live_q;
  logic [Tags-1:0] sent_q;
  logic [Tags-1:0] write_q;
  logic [Tags-1:0][ModPortBits-1:0] port_q;
  logic [Tags-1:0][ModRegIndexBits-1:0] index_q;
  logic [Tags-1:0][WordBits-1:0] data_q;
  logic [Tags-1:0][SlotBits-1:0] slot_q;
  logic [Tags-1:0][SerialBits-1:0] uses_q;
  logic [Tags-1:0][SerialBits-1:0] serial;
  logic [Tags-1:0] close_q;

  // request queue, in the order of the starts
  entry_t [Tags-1:0] queue_q;
  logic [QueueBits-1:0] first_q;
  logic [QueueBits-1:0] tail_q;
  logic [CountBits-1:0] count_q;
  entry_t head_q;
  entry_t tail;
  logic [QueueBits-1:0] head_next;
  logic [TagIndexBits-1:0] head_index;
  logic [TagIndexBits-1:0] rsp_index;
  logic [TagIndexBits-1:0] open_index;
  logic [TagIndexBits-1:0] timeout_index;
  logic [TagIndexBits-1:0] close_index;
  logic head_live;
  logic head_end;
  logic push;
  logic pop;
  logic send;

  // outcomes
  logic [Modules-1:0] fence;
  logic [Tags-1:0] fence_end;
  logic [Tags-1:0] timeout_now;
  logic [Tags-1:0] timeout_end;
  logic [Tags-1:0] timeout_report;
  logic [Tags-1:0] close_ready;
  logic [Tags-1:0] rsp_end;
  logic [Tags-1:0] open_mask;
  logic [Tags-1:0] close_mask;
  logic [ModTagBits-1:0] rsp_tag;
  logic [SerialBits-1:0] rsp_serial;
  logic rsp_error;
  logic [ModTagBits-1:0] close_tag;
  logic err_valid_q;
  crn_err_t err_q;

  assign fence = Modules'(fence_i);

  // per-tag tables hold only the tags in use
  assign head_index = head_q.tag[TagIndexBits-1:0];
  assign open_index = open_tag_i[TagIndexBits-1:0];
  assign timeout_index = mod_timeout_tag_i[TagIndexBits-1:0];
  assign close_index = close_tag[TagIndexBits-1:0];

  // the serial number of a tag's access is the count of accesses given the tag, less one
  always_comb begin
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      serial[tag] = uses_q[tag] - 1'b1;
    end
  end

  // request at the head, withdrawn when its access ends first. A withdrawn entry has fewer
  // than Tags entries behind it, so no later access on its tag has its serial number
  assign head_live = (count_q != '0) && live_q[head_index] && !sent_q[head_index] &&
      (serial[head_index] == head_q.serial);
  assign head_end = fence[port_q[head_index]] || (mod_timeout_i && mod_timeout_tag_i == head_q.tag);
  assign host_req_valid_o = head_live && !head_end;
  assign send = host_req_valid_o && host_req_ready_i;
  assign pop = (count_q != '0) && (send || !head_live || head_end);
  assign push = open_i;
  assign room_o = 32'(count_q) < Tags;

  always_comb begin
    host_req_msg_o = '0;
    host_req_msg_o.opcode = write_q[head_index] ? OpRegWrite : OpRegRead;
    host_req_msg_o.src = NodeBits'(NodeHost);
    host_req_msg_o.dst = NodeBits'(port_q[head_index]);
    host_req_msg_o.tag = {head_q.serial, head_q.tag};
    host_req_msg_o.payload[PayloadIndexLsb+:ModRegIndexBits] = index_q[head_index];
    host_req_msg_o.payload[WordBits-1:0] = data_q[head_index];
  end

  // the fence wins over a timeout, and a timeout over a response
  assign rsp_tag = host_rsp_msg_i.tag[ModTagBits-1:0];
  assign rsp_serial = host_rsp_msg_i.tag[MsgTagBits-1:ModTagBits];
  assign rsp_index = rsp_tag[TagIndexBits-1:0];
  assign rsp_error = host_rsp_msg_i.payload[PayloadErrorBit] ||
      (host_rsp_msg_i.opcode != (write_q[rsp_index] ? OpRegWriteResp : OpRegReadResp));

  always_comb begin
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      fence_end[tag] = live_q[tag] && fence[port_q[tag]];
      timeout_now[tag] = mod_timeout_i && (mod_timeout_tag_i == ModTagBits'(tag));
      timeout_end[tag] = live_q[tag] && timeout_now[tag] && !fence_end[tag];
      rsp_end[tag] = live_q[tag] && sent_q[tag] && host_rsp_valid_i &&
          (rsp_tag == ModTagBits'(tag)) && (rsp_serial == serial[tag]) &&
          (host_rsp_msg_i.src == NodeBits'(port_q[tag])) && !fence_end[tag] && !timeout_now[tag];
      timeout_report[tag] = timeout_end[tag] && sent_q[tag];
      open_mask[tag] = open_i && (open_tag_i == ModTagBits'(tag));
      end_o[tag] = fence_end[tag] || timeout_end[tag] || rsp_end[tag];
      end_write_o[tag] = write_q[tag];
      end_slot_o[tag] = slot_q[tag];
      end_resp_o[tag] = (rsp_end[tag] && !rsp_error) ? RespOkay : RespSlverr;
      end_data_o[tag] = (rsp_end[tag] && !rsp_error && !write_q[tag]) ?
          host_rsp_msg_i.payload[WordBits-1:0] : '0;
    end
  end

  // closes, lowest tag first. The timeout pulse of a tag has already freed it at the
  // tracker, which may hand it out again in the same cycle, so its close is never sent.
  assign close_ready = close_q & ~timeout_now;

  always_comb begin
    close_tag = '0;
    for (int tag = Tags - 1; tag >= 0; tag--) begin
      if (close_ready[tag]) begin
        close_tag = ModTagBits'(tag);
      end
    end
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      close_mask[tag] = close_ready[tag] && (close_tag == ModTagBits'(tag));
    end
  end

  assign mod_close_o = (close_ready != '0);
  assign mod_close_tag_o = close_tag;

  // a timed-out tag is already free at the tracker, so its close is dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      sent_q  <= '0;
      close_q <= '0;
      uses_q  <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (open_mask[tag]) begin
          live_q[tag] <= 1'b1;
          sent_q[tag] <= 1'b0;
          uses_q[tag] <= uses_q[tag] + 1'b1;
        end else if (end_o[tag]) begin
          live_q[tag] <= 1'b0;
        end else if (send && head_q.tag == ModTagBits'(tag)) begin
          sent_q[tag] <= 1'b1;
        end
        close_q[tag] <= ((close_q[tag] && !close_mask[tag]) || fence_end[tag] || rsp_end[tag]) &&
            !timeout_now[tag];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      port_q  <= '0;
      index_q <= '0;
      data_q  <= '0;
      slot_q  <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (open_mask[tag]) begin
          write_q[tag] <= open_write_i;
          port_q[tag]  <= open_port_i;
          index_q[tag] <= open_index_i;
          data_q[tag]  <= open_write_i ? open_data_i : '0;
          slot_q[tag]  <= open_slot_i;
        end
      end
    end
  end

  // the head entry is kept in a register of its own, out of the request valid path
  assign tail = '{tag: open_tag_i, serial: uses_q[open_index]};
  assign head_next = pop ? ((32'(first_q) == Tags - 1) ? '0 : first_q + 1'b1) : first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      first_q <= '0;
      tail_q  <= '0;
      count_q <= '0;
      head_q  <= '0;
    end else begin
      if (push) begin
        queue_q[tail_q] <= tail;
        tail_q <= (32'(tail_q) == Tags - 1) ? '0 : tail_q + 1'b1;
      end
      first_q <= head_next;
      count_q <= count_q + CountBits'(push) - CountBits'(pop);
      head_q  <= (count_q == CountBits'(pop)) ? tail : queue_q[head_next];
    end
  end

  // timeout report of a sent access, at most one a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= (timeout_report != '0);
      if (timeout_report != '0) begin
        err_q.cause <= ErrModuleTimeout;
        err_q.port  <= PortIdBits'(port_q[timeout_index]);
        err_q.info  <= ErrInfoBits'(index_q[timeout_index]);
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  always_comb begin
    for (int unsigned port = 0; port < Acq; port++) begin
      quiet_o[port] = 1'b1;
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (live_q[tag] && port_q[tag] == ModPortBits'(port)) begin
          quiet_o[port] = 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // the report due for a timeout of a sent access to a module that is not fenced
  logic report_due_q;
  crn_err_t report_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_due_q <= 1'b0;
      report_expected_q <= '0;
    end else begin
      report_due_q <= mod_timeout_i && (32'(mod_timeout_tag_i) < Tags) && live_q[timeout_index] &&
          sent_q[timeout_index] && !fence[port_q[timeout_index]];
      report_expected_q <= '{
          cause: ErrModuleTimeout,
          port: PortIdBits'(port_q[timeout_index]),
          info: ErrInfoBits'(index_q[timeout_index])
      };
    end
  end

  initial begin
    assert (Tags >= 1 && Tags <= 2 ** ModTagBits)
    else $fatal(1, "module tag count does not fit the tag number");
  end

  // live accesses alone can then never fill a virtual queue of the network
  initial begin
    assert (Cfg.mod_tags <= Cfg.ctl_queue_depth)
    else $fatal(1, "more module tags than control queue entries");
  end

  open_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_i |-> room_o);
  open_of_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_i |-> 32'(open_tag_i) < Tags && ((!live_q[open_index] && !close_q[open_index]) ||
      timeout_now[open_index]));
  open_of_live_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_i |-> 32'(open_port_i) < Acq && !fence[open_port_i]);
  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_req_valid_o && !host_req_ready_i |=> (host_req_valid_o && $stable(
      host_req_msg_o
  )) || head_end);
  close_of_ended_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mod_close_o |-> !live_q[close_index] && !open_mask[close_index] && !timeout_now[close_index]);
  sent_timeout_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o == report_due_q);
  report_names_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o |-> err_o == report_expected_q);
  one_timeout_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(timeout_end) <= 1);
  one_response_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(rsp_end) <= 1);
  head_register_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q != '0 |-> head_q == queue_q[first_q]);
  queue_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Tags);
  send_of_live_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send |-> live_q[head_index] && !sent_q[head_index] && !end_o[head_index]);
  response_of_sent_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_end != '0 |-> (rsp_end & sent_q & live_q) == rsp_end);
`endif

endmodule
