module tb_crn_tracker;
  import crn_pkg::*;

  // the reduced sizes of the formal runs and layout, or the shipped ones
`ifdef CRN_TB_REDUCED
  localparam crn_cfg_t Cfg = CrnCfgReduced;
`else
  localparam crn_cfg_t Cfg = CrnCfgFull;
`endif
  localparam int Tags = Cfg.mem_tags;
  localparam int Reqs = Cfg.req_ports;
  localparam int Ports = Cfg.mem_ports;
  localparam int Cap = Cfg.req_max_tags;
  localparam int ModTags = Cfg.mod_tags;
  localparam int SlotBits = $clog2(Cfg.rob_slots);
  localparam int BeatBits = 4;
  localparam int ModTagBits = 2;
  localparam int MemTimeout = 600;
  localparam int ModTimeout = 40;
  localparam int MaxErrors = 20;
  localparam int WatchdogCycles = 120000;

  // requester and memory behaviour
  typedef enum int {
    ReqIdle,
    ReqRandom,
    ReqSaturate
  } req_mode_e;

  typedef enum int {
    MemNormal,
    MemHold
  } mem_mode_e;

  typedef struct {
    bit busy;
    int owner;
    bit write;
    int port;
    int slot;
    int beat;
    longint grant_cycle;
    longint free_cycle;
    bit reported;
    // bridge side
    longint issue_plan;
    bit issue_sent;
    bit issued;
    longint issue_cycle;
    // memory side
    int len;
    int sent;
    bit final_sent;
    longint ready_cycle;
    bit stuck;
    bit release_now;
  } tag_s;

  typedef struct {
    bit valid;
    logic [SlotBits-1:0] slot;
    logic [BeatBits-1:0] beat;
    logic [DataBits-1:0] data;
    logic [1:0] resp;
  } rob_exp_s;

  typedef struct {
    bit valid;
    logic [TagBits-1:0] tag;
    logic [1:0] resp;
  } bresp_exp_s;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int unsigned seed;

  // dut ports
  logic [Reqs-1:0] tag_req;
  logic [Reqs-1:0] tag_write;
  logic [Reqs-1:0][MemPortBits-1:0] tag_port;
  logic [Reqs-1:0][SlotBits-1:0] tag_slot;
  logic [Reqs-1:0] tag_gnt;
  logic [Reqs-1:0] tag_wait;
  bit [Reqs-1:0] expect_wait;
  logic [Reqs-1:0][TagBits-1:0] tag_id;
  logic [Ports-1:0] rd_valid;
  crn_mem_r_t [Ports-1:0] rd;
  logic [Reqs-1:0][Ports-1:0] rob_valid;
  logic [Reqs-1:0][Ports-1:0][SlotBits-1:0] rob_slot;
  logic [Reqs-1:0][Ports-1:0][BeatBits-1:0] rob_beat;
  logic [Reqs-1:0][Ports-1:0][DataBits-1:0] rob_data;
  logic [Reqs-1:0][Ports-1:0][1:0] rob_resp;
  logic [Ports-1:0] wr_rsp_valid;
  crn_mem_b_t [Ports-1:0] wr_rsp;
  logic [Reqs-1:0][Ports-1:0] bresp_valid;
  logic [Reqs-1:0][Ports-1:0][TagBits-1:0] bresp_tag;
  logic [Reqs-1:0][Ports-1:0][1:0] bresp_resp;
  logic mod_open;
  logic [2:0] mod_port;
  logic [ModTagBits-1:0] mod_tag;
  logic mod_ready;
  logic mod_close;
  logic [ModTagBits-1:0] mod_close_tag;
  logic mod_timeout;
  logic [ModTagBits-1:0] mod_timeout_tag;
  logic [Tags-1:0] tag_busy;
  logic [Tags-1:0][ReqBits-1:0] tag_owner;
  logic err_valid;
  crn_err_t err;
  crn_sw_cfg_t sw_cfg;
  logic [Ports-1:0] issue_valid;
  logic [Ports-1:0][TagBits-1:0] issue_tag;
  logic [Ports-1:0][BeatBits-1:0] issue_len;
  logic [Ports-1:0] issue_drop;
  logic [Ports-1:0] mem_fence;
  logic [Ports-1:0] mem_clear;
  logic [Ports-1:0] mem_quiet;
  logic [Reqs-1:0] req_fence;
  logic [Reqs-1:0] req_clear;
  logic [Reqs-1:0] req_quiet;

  crn_tracker #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .tag_req_i        (tag_req),
      .tag_write_i      (tag_write),
      .tag_port_i       (tag_port),
      .tag_slot_i       (tag_slot),
      .tag_gnt_o        (tag_gnt),
      .tag_wait_o       (tag_wait),
      .tag_id_o         (tag_id),
      .rd_valid_i       (rd_valid),
      .rd_i             (rd),
      .rob_valid_o      (rob_valid),
      .rob_slot_o       (rob_slot),
      .rob_beat_o       (rob_beat),
      .rob_data_o       (rob_data),
      .rob_resp_o       (rob_resp),
      .wr_rsp_valid_i   (wr_rsp_valid),
      .wr_rsp_i         (wr_rsp),
      .bresp_valid_o    (bresp_valid),
      .bresp_tag_o      (bresp_tag),
      .bresp_resp_o     (bresp_resp),
      .mod_open_i       (mod_open),
      .mod_port_i       (mod_port),
      .mod_tag_o        (mod_tag),
      .mod_ready_o      (mod_ready),
      .mod_close_i      (mod_close),
      .mod_close_tag_i  (mod_close_tag),
      .mod_timeout_o    (mod_timeout),
      .mod_timeout_tag_o(mod_timeout_tag),
      .issue_valid_i    (issue_valid),
      .issue_tag_i      (issue_tag),
      .issue_len_i      (issue_len),
      .issue_drop_i     (issue_drop),
      .mem_fence_i      (mem_fence),
      .mem_clear_i      (mem_clear),
      .mem_quiet_o      (mem_quiet),
      .req_fence_i      (req_fence),
      .req_clear_i      (req_clear),
      .req_quiet_o      (req_quiet),
      .tag_busy_o       (tag_busy),
      .tag_owner_o      (tag_owner),
      .err_valid_o      (err_valid),
      .err_o            (err),
      .sw_cfg_i         (sw_cfg)
  );

  // scoreboard state
  bit contain_mode;
  tag_s tags[Tags];
  int held[Reqs];
  req_mode_e req_mode[Reqs];
  int req_percent[Reqs];
  mem_mode_e mem_mode;
  int stuck_percent;
  int junk_percent;
  int read_percent;
  int write_percent;
  int mod_percent;
  int long_percent;
  bit req_taken[Reqs];
  int rr_next;
  // held counts and weights of the cycle before, which order the requesters
  int order_held[Reqs];
  int order_weight[Reqs];
  // timer scan model
  longint since_reset;
  longint reset_cycle;
  bit scan_valid;
  int scan_tag;
  bit err_expected;
  int err_expected_tag;
  bit mod_taken;
  bit stale_mode;
  longint timer_on_cycle;

  // response input stage as the scoreboard sees it
  logic [Ports-1:0] seen_rd_valid;
  crn_mem_r_t [Ports-1:0] seen_rd;
  logic [Ports-1:0] seen_wr_valid;
  crn_mem_b_t [Ports-1:0] seen_wr;
  rob_exp_s rob_exp[Reqs][Ports];
  bresp_exp_s bresp_exp[Reqs][Ports];

  // module tags
  bit mod_busy[ModTags];
  longint mod_open_cycle[ModTags];
  longint mod_close_plan[ModTags];
  int mod_next;
  bit mod_exp_valid;
  int mod_exp_tag;

  // statistics
  int unsigned n_grants;
  int unsigned n_multi_grants;
  int unsigned n_beats;
  int unsigned n_bresps;
  int unsigned n_junk;
  int unsigned n_timeouts;
  int unsigned n_late;
  int unsigned n_long_queued;
  int unsigned n_mod_opens;
  int unsigned n_mod_timeouts;
  int unsigned n_resets;
  int unsigned n_full_rate;
  int unsigned fair_frees;
  int unsigned weighted_frees;
  real held_mean[Reqs];

  task automatic fail(string what);
    errors++;
    $error("tb_crn_tracker cycle %0d: %s", cycle, what);
    if (errors >= MaxErrors) $fatal(1, "tb_crn_tracker: stopped after %0d errors", errors);
  endtask

  function automatic logic [DataBits-1:0] random_data();
    logic [DataBits-1:0] value;
    for (int i = 0; i < DataBits / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int free_tags();
    int count = 0;
    for (int t = 0; t < Tags; t++) if (!tags[t].busy) count++;
    return count;
  endfunction

  function automatic int busy_tags();
    return Tags - free_tags();
  endfunction

  task automatic clear_model();
    expect_wait = '0;
    for (int t = 0; t < Tags; t++) begin
      tags[t] = '{default: 0};
      tags[t].free_cycle = -10;
    end
    for (int r = 0; r < Reqs; r++) begin
      held[r] = 0;
      req_taken[r] = 0;
      for (int m = 0; m < Ports; m++) begin
        rob_exp[r][m]   = '{default: 0};
        bresp_exp[r][m] = '{default: 0};
      end
    end
    seen_rd_valid = '0;
    seen_wr_valid = '0;
    rr_next = 0;
    for (int r = 0; r < Reqs; r++) begin
      order_held[r]   = 0;
      order_weight[r] = 1;
    end
    since_reset = 0;
    scan_valid = 0;
    scan_tag = 0;
    err_expected = 0;
    err_expected_tag = 0;
    for (int k = 0; k < ModTags; k++) begin
      mod_busy[k] = 0;
      mod_open_cycle[k] = 0;
      mod_close_plan[k] = 0;
    end
    mod_next = 0;
    mod_taken = 0;
    mod_exp_valid = 0;
    mod_exp_tag = 0;
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // stimulus, driven on the falling edge

  function automatic int pick_response(int m, bit write);
    int candidates[$];
    int chosen;
    longint oldest;
    for (int t = 0; t < Tags; t++) begin
      if (tags[t].busy && tags[t].issued && tags[t].port == m && tags[t].write == write &&
          !tags[t].final_sent && cycle >= tags[t].ready_cycle &&
          (!tags[t].stuck || tags[t].release_now) &&
          (mem_mode == MemNormal || tags[t].release_now)) begin
        candidates.push_back(t);
      end
    end
    if (candidates.size() == 0) return -1;
    // mostly one of the older bursts, so no burst waits long
    candidates.sort() with (tags[item].grant_cycle);
    chosen = candidates[$urandom_range(0, (candidates.size()>4)?3 : candidates.size()-1)];
    return chosen;
  endfunction

  function automatic int pick_junk_target(int m, bit want_other_port);
    int candidates[$];
    for (int t = 0; t < Tags; t++) begin
      if (tags[t].busy && !tags[t].final_sent && ((tags[t].port != m) == want_other_port)) begin
        candidates.push_back(t);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  task automatic drive_requests();
    for (int r = 0; r < Reqs; r++) begin
      if (!tag_req[r] || req_taken[r]) begin
        bit want;
        case (req_mode[r])
          ReqSaturate: want = 1;
          ReqRandom: want = ($urandom_range(0, 99) < req_percent[r]);
          default: want = 0;
        endcase
        tag_req[r]   = want;
        tag_write[r] = $urandom_range(0, 2) == 0;
        tag_port[r]  = MemPortBits'($urandom_range(0, Ports - 1));
        tag_slot[r]  = SlotBits'($urandom);
        req_taken[r] = 0;
      end
    end
  endtask

  task automatic drive_memory();
    for (int m = 0; m < Ports; m++) begin
      int t;
      if (stale_mode) begin
        // responses for tags that are all free
        rd_valid[m] = 1'b1;
        rd[m].id = MemIdBits'($urandom_range(0, Tags - 1));
        rd[m].last = 1'($urandom);
        wr_rsp_valid[m] = 1'b1;
        wr_rsp[m].id = MemIdBits'($urandom_range(0, Tags - 1));
        n_junk += 2;
        continue;
      end
      // read channel
      rd_valid[m] = 1'b0;
      rd[m].id = MemIdBits'($urandom);
      rd[m].data = random_data();
      rd[m].resp = 2'($urandom);
      rd[m].last = 1'($urandom);
      t = ($urandom_range(0, 99) < read_percent) ? pick_response(m, 1'b0) : -1;
      if (t >= 0) begin
        rd_valid[m] = 1'b1;
        rd[m].id = MemIdBits'(t);
        tags[t].sent++;
        rd[m].last = (tags[t].sent == tags[t].len);
        if (rd[m].last) tags[t].final_sent = 1;
      end else if ($urandom_range(0, 99) < junk_percent) begin
        int kind = $urandom_range(0, 2);
        rd_valid[m] = 1'b1;
        n_junk++;
        if (kind == 0) begin
          rd[m].id = MemIdBits'({$urandom_range(1, 3), 6'($urandom)});
        end else begin
          // a busy tag of another port, or a write tag of this port
          t = pick_junk_target(m, kind == 1);
          if (t < 0 || (kind == 2 && !tags[t].write)) begin
            rd[m].id = MemIdBits'({2'b01, 6'($urandom)});
          end else begin
            rd[m].id = MemIdBits'(t);
          end
        end
      end
      // write response channel
      wr_rsp_valid[m] = 1'b0;
      wr_rsp[m].id = MemIdBits'($urandom);
      wr_rsp[m].resp = 2'($urandom);
      t = ($urandom_range(0, 99) < write_percent) ? pick_response(m, 1'b1) : -1;
      if (t >= 0) begin
        wr_rsp_valid[m] = 1'b1;
        wr_rsp[m].id = MemIdBits'(t);
        tags[t].final_sent = 1;
      end else if ($urandom_range(0, 99) < junk_percent) begin
        int kind = $urandom_range(0, 2);
        wr_rsp_valid[m] = 1'b1;
        n_junk++;
        if (kind == 0) begin
          wr_rsp[m].id = MemIdBits'({$urandom_range(1, 3), 6'($urandom)});
        end else begin
          t = pick_junk_target(m, kind == 1);
          if (t < 0 || (kind == 2 && tags[t].write)) begin
            wr_rsp[m].id = MemIdBits'({2'b01, 6'($urandom)});
          end else begin
            wr_rsp[m].id = MemIdBits'(t);
          end
        end
      end
    end
  endtask

  // the bridge of each port reports one burst a cycle, the oldest one due
  task automatic drive_issues();
    for (int m = 0; m < Ports; m++) begin
      int pick = -1;
      issue_valid[m] = 1'b0;
      issue_tag[m] = TagBits'($urandom);
      issue_len[m] = BeatBits'($urandom);
      issue_drop[m] = 1'b0;
      for (int t = 0; t < Tags; t++) begin
        if (tags[t].busy && tags[t].port == m && !tags[t].issue_sent &&
            (cycle >= tags[t].issue_plan || tags[t].release_now) &&
            (pick < 0 || tags[t].grant_cycle < tags[pick].grant_cycle)) begin
          pick = t;
        end
      end
      if (pick >= 0) begin
        issue_valid[m] = 1'b1;
        issue_tag[m] = TagBits'(pick);
        issue_len[m] = BeatBits'(tags[pick].len - 1);
        tags[pick].issue_sent = 1;
      end
    end
  endtask

  task automatic drive_module_tags();
    if (mod_taken) mod_open = 1'b0;
    mod_taken = 0;
    if (!mod_open && $urandom_range(0, 99) < mod_percent) begin
      mod_open = 1'b1;
      mod_port = 3'($urandom);
    end
    mod_close = 1'b0;
    mod_close_tag = ModTagBits'($urandom);
    for (int k = 0; k < ModTags; k++) begin
      if (mod_busy[k] && cycle >= mod_close_plan[k] && !mod_close) begin
        mod_close = 1'b1;
        mod_close_tag = ModTagBits'(k);
      end
    end
    // a late or stray close, which must be ignored
    if (!mod_close && $urandom_range(0, 99) < 3) mod_close = 1'b1;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      tag_req <= '0;
      rd_valid <= '0;
      wr_rsp_valid <= '0;
      mod_open <= 1'b0;
      mod_close <= 1'b0;
      issue_valid <= '0;
    end else if (!contain_mode) begin
      drive_requests();
      drive_issues();
      drive_memory();
      drive_module_tags();
    end
  end

  // scoreboard, on the rising edge

  task automatic check_outputs();
    for (int r = 0; r < Reqs; r++) begin
      for (int m = 0; m < Ports; m++) begin
        if (rob_valid[r][m] !== rob_exp[r][m].valid) begin
          fail($sformatf(
               "rob_valid[%0d][%0d] is %b, expected %b", r, m, rob_valid[r][m], rob_exp[r][m].valid
               ));
        end else if (rob_exp[r][m].valid) begin
          if (rob_slot[r][m] !== rob_exp[r][m].slot || rob_beat[r][m] !== rob_exp[r][m].beat ||
              rob_data[r][m] !== rob_exp[r][m].data || rob_resp[r][m] !== rob_exp[r][m].resp) begin
            fail($sformatf(
                 "read beat to %0d port %0d: slot %0d beat %0d resp %0d, expected %0d %0d %0d",
                 r,
                 m,
                 rob_slot[r][m],
                 rob_beat[r][m],
                 rob_resp[r][m],
                 rob_exp[r][m].slot,
                 rob_exp[r][m].beat,
                 rob_exp[r][m].resp
                 ));
          end
        end
        if (bresp_valid[r][m] !== bresp_exp[r][m].valid) begin
          fail($sformatf(
               "bresp_valid[%0d][%0d] is %b, expected %b",
               r,
               m,
               bresp_valid[r][m],
               bresp_exp[r][m].valid
               ));
        end else if (bresp_exp[r][m].valid) begin
          if (bresp_tag[r][m] !== bresp_exp[r][m].tag || bresp_resp[r][m] !== bresp_exp[r][m].resp) begin
            fail($sformatf(
                 "write response to %0d port %0d: tag %0d resp %0d, expected %0d %0d",
                 r,
                 m,
                 bresp_tag[r][m],
                 bresp_resp[r][m],
                 bresp_exp[r][m].tag,
                 bresp_exp[r][m].resp
                 ));
          end
        end
      end
    end
  endtask

  // responses seen last cycle meet the tag table now
  task automatic lookup(ref int frees[$]);
    for (int r = 0; r < Reqs; r++) begin
      for (int m = 0; m < Ports; m++) begin
        rob_exp[r][m].valid   = 0;
        bresp_exp[r][m].valid = 0;
      end
    end
    for (int m = 0; m < Ports; m++) begin
      if (seen_rd_valid[m]) begin
        int t = int'(seen_rd[m].id[TagBits-1:0]);
        if (seen_rd[m].id[7:6] == 2'b00 && tags[t].busy && !tags[t].write && tags[t].port == m) begin
          int r = tags[t].owner;
          rob_exp[r][m].valid = 1;
          rob_exp[r][m].slot  = SlotBits'(tags[t].slot);
          rob_exp[r][m].beat  = BeatBits'(tags[t].beat);
          rob_exp[r][m].data  = seen_rd[m].data;
          rob_exp[r][m].resp  = seen_rd[m].resp;
          tags[t].beat++;
          n_beats++;
          if (seen_rd[m].last) frees.push_back(t);
        end
      end
      if (seen_wr_valid[m]) begin
        int t = int'(seen_wr[m].id[TagBits-1:0]);
        if (seen_wr[m].id[7:6] == 2'b00 && tags[t].busy && tags[t].write && tags[t].port == m) begin
          int r = tags[t].owner;
          bresp_exp[r][m].valid = 1;
          bresp_exp[r][m].tag   = TagBits'(t);
          bresp_exp[r][m].resp  = seen_wr[m].resp;
          n_bresps++;
          frees.push_back(t);
        end
      end
    end
  endtask

  // grants of this cycle against the table of this cycle: the granted requesters are the
  // first ones in the order of smallest held / weight ratio, taken from the held counts and
  // weights of the cycle before, ties from the round-robin pointer on
  function automatic int weight_of(int r);
    return (sw_cfg.weight[r] == 0) ? 1 : int'(sw_cfg.weight[r]);
  endfunction

  function automatic bit served_before(int a, int b);
    int left = order_held[a] * order_weight[b];
    int right = order_held[b] * order_weight[a];
    if (left != right) return left < right;
    return ((a - rr_next + Reqs) % Reqs) < ((b - rr_next + Reqs) % Reqs);
  endfunction

  task automatic check_grants();
    int order[$];
    int granted = 0;
    bit used[Tags];
    for (int t = 0; t < Tags; t++) used[t] = 0;
    for (int r = 0; r < Reqs; r++) begin
      if (tag_req[r] && held[r] < Cap) order.push_back(r);
    end
    for (int i = 1; i < order.size(); i++) begin
      for (int j = i; j > 0 && served_before(order[j], order[j-1]); j--) begin
        int swap = order[j];
        order[j]   = order[j-1];
        order[j-1] = swap;
      end
    end
    for (int r = 0; r < Reqs; r++) begin
      if (tag_gnt[r] === 1'b1) begin
        int t = int'(tag_id[r]);
        granted++;
        if (t >= Tags || tags[t].busy || used[t]) fail($sformatf("tag %0d granted while busy", t));
        used[t] = 1;
      end else if (tag_gnt[r] !== 1'b0) begin
        fail($sformatf("tag_gnt[%0d] unknown", r));
      end
    end
    if (granted > order.size() || granted > free_tags()) begin
      fail($sformatf("%0d grants for %0d waiting requesters", granted, order.size()));
    end else begin
      for (int i = 0; i < order.size(); i++) begin
        if ((tag_gnt[order[i]] === 1'b1) != (i < granted)) begin
          fail($sformatf(
               "requester %0d (%0d held) granted %b out of order",
               order[i],
               held[order[i]],
               tag_gnt[order[i]]
               ));
        end
      end
      if (granted > 0) rr_next = (order[granted-1] + 1) % Reqs;
    end
    if (order.size() > 0 && free_tags() > 0 && granted == 0) begin
      fail("a requester waits with a tag free and nothing was granted");
    end
    // a request left without a tag shows as waiting in the next cycle, at the cap or not
    if (tag_wait !== expect_wait) begin
      fail($sformatf("tag_wait %b, expected %b", tag_wait, expect_wait));
    end
    for (int r = 0; r < Reqs; r++) expect_wait[r] = tag_req[r] && (tag_gnt[r] !== 1'b1);
    if (granted > 1) n_multi_grants++;
  endtask

  task automatic apply(ref int frees[$]);
    foreach (frees[i]) begin
      int t = frees[i];
      tags[t].busy = 0;
      tags[t].free_cycle = cycle;
      held[tags[t].owner]--;
      if (tags[t].reported) n_late++;
    end
    for (int r = 0; r < Reqs; r++) begin
      if (tag_gnt[r] === 1'b1) begin
        int t = int'(tag_id[r]);
        tags[t] = '{default: 0};
        tags[t].busy = 1;
        tags[t].owner = r;
        tags[t].write = tag_write[r];
        tags[t].port = int'(tag_port[r]);
        tags[t].slot = int'(tag_slot[r]);
        tags[t].grant_cycle = cycle;
        tags[t].len = tag_write[r] ? 1 : $urandom_range(1, 16);
        tags[t].ready_cycle = cycle + 2 + longint'($urandom_range(0, 40));
        tags[t].stuck = $urandom_range(0, 999) < stuck_percent * 10;
        // now and then a burst waits in its queue for longer than the limit
        if ($urandom_range(0, 99) < long_percent) begin
          tags[t].issue_plan = cycle + 1 + longint'($urandom_range(MemTimeout + Tags, 2 * MemTimeout));
        end else begin
          tags[t].issue_plan = cycle + 1 + longint'($urandom_range(0, 20));
        end
        held[r]++;
        req_taken[r] = 1;
        n_grants++;
      end
    end
  endtask

  // The scan reads tag n mod Tags in the n-th cycle after reset, and a tag read in cycle n
  // whose age is at least the limit in cycle n+1 is reported in cycle n+2. The age counts from
  // the cycle of the issue report, and a tag not reported issued before cycle n is not timed.
  task automatic check_timers();
    int limit = int'(sw_cfg.mem_timeout);
    bit hit;
    if (err_valid !== err_expected) begin
      fail($sformatf(
           "err_valid_o is %b, expected %b (tag %0d)", err_valid, err_expected, err_expected_tag));
    end else if (err_expected) begin
      int t = err_expected_tag;
      n_timeouts++;
      if (err.cause != ErrMemTimeout || int'(err.info) != t ||
          err.port != PortMem0 + PortIdBits'(tags[t].port)) begin
        fail($sformatf(
             "error report cause %0d port %0d info %0d, expected tag %0d",
             err.cause,
             err.port,
             err.info,
             t
             ));
      end
    end
    hit = scan_valid && tags[scan_tag].busy && limit != 0 &&
        cycle - tags[scan_tag].issue_cycle >= longint'(limit);
    err_expected = hit;
    err_expected_tag = scan_tag;
    if (hit) tags[scan_tag].reported = 1;
    scan_tag   = int'(since_reset % longint'(Tags));
    scan_valid = tags[scan_tag].busy && tags[scan_tag].issued && !tags[scan_tag].reported;
    since_reset++;
    // the specified bound follows from the scan
    if (limit != 0) begin
      for (int t = 0; t < Tags; t++) begin
        longint start = tags[t].issue_cycle + longint'(limit);
        if (start < timer_on_cycle) start = timer_on_cycle;
        if (tags[t].busy && tags[t].issued && !tags[t].reported && cycle > start + longint'(Tags)) begin
          fail($sformatf(
               "tag %0d issued %0d cycles ago without a timeout", t, cycle - tags[t].issue_cycle));
          tags[t].reported = 1;
        end
      end
    end
  endtask

  // reports of this cycle, seen by the scan from the next cycle on
  task automatic take_issues();
    for (int m = 0; m < Ports; m++) begin
      if (issue_valid[m] === 1'b1) begin
        int t = int'(issue_tag[m]);
        tags[t].issued = 1;
        tags[t].issue_cycle = cycle;
        if (tags[t].ready_cycle <= cycle) tags[t].ready_cycle = cycle + 1 + longint'($urandom_range(0, 20));
        if (cycle - tags[t].grant_cycle > longint'(MemTimeout + Tags)) n_long_queued++;
      end
    end
  endtask

  task automatic check_module_tags();
    int limit = int'(sw_cfg.mod_timeout);
    bit any_free = 0;
    int pick = -1;
    bit closed[ModTags];
    int fire = -1;
    // timeout pulse predicted last cycle
    if (mod_timeout !== mod_exp_valid || (mod_exp_valid && int'(mod_timeout_tag) != mod_exp_tag)) begin
      fail($sformatf(
           "mod_timeout %b tag %0d, expected %b tag %0d",
           mod_timeout,
           mod_timeout_tag,
           mod_exp_valid,
           mod_exp_tag
           ));
    end
    if (mod_timeout === 1'b1) n_mod_timeouts++;
    // open handshake
    for (int i = 0; i < ModTags; i++) begin
      int k = (mod_next + i) % ModTags;
      if (!mod_busy[k] && pick < 0) pick = k;
    end
    any_free = pick >= 0;
    if (mod_ready !== any_free)
      fail($sformatf("mod_ready_o %b with a free tag %b", mod_ready, any_free));
    // close and expiry of this cycle
    for (int k = 0; k < ModTags; k++)
      closed[k] = mod_close && int'(mod_close_tag) == k && mod_busy[k];
    for (int k = ModTags - 1; k >= 0; k--) begin
      if (mod_busy[k] && !closed[k] && limit != 0 && cycle - mod_open_cycle[k] >= longint'(limit))
        fire = k;
    end
    for (int k = 0; k < ModTags; k++) if (closed[k]) mod_busy[k] = 0;
    mod_exp_valid = fire >= 0;
    mod_exp_tag   = (fire >= 0) ? fire : 0;
    if (fire >= 0) mod_busy[fire] = 0;
    if (mod_open && mod_ready) begin
      if (int'(mod_tag) != pick)
        fail($sformatf("module tag %0d opened, expected %0d", mod_tag, pick));
      mod_busy[pick] = 1;
      mod_open_cycle[pick] = cycle;
      mod_close_plan[pick] = cycle + longint'($urandom_range(1, ModTimeout + 8));
      mod_next = (pick + 1) % ModTags;
      n_mod_opens++;
      mod_taken = 1;
    end
  endtask

  task automatic check_table();
    for (int t = 0; t < Tags; t++) begin
      if (tag_busy[t] !== tags[t].busy) fail($sformatf("tag_busy_o[%0d] is %b", t, tag_busy[t]));
      if (tags[t].busy && int'(tag_owner[t]) != tags[t].owner) begin
        fail($sformatf("tag_owner_o[%0d] is %0d, expected %0d", t, tag_owner[t], tags[t].owner));
      end
    end
    for (int r = 0; r < Reqs; r++) begin
      if (held[r] > Cap) fail($sformatf("requester %0d holds %0d tags", r, held[r]));
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_model();
    end else if (contain_mode) begin
      cycle++;
    end else begin
      int frees[$];
      frees.delete();
      cycle++;
      check_outputs();
      check_table();
      lookup(frees);
      check_grants();
      for (int r = 0; r < Reqs; r++) begin
        order_held[r]   = held[r];
        order_weight[r] = weight_of(r);
      end
      check_timers();
      apply(frees);
      take_issues();
      check_module_tags();
      if (rd_valid == '1 && !stale_mode) n_full_rate++;
      seen_rd_valid = rd_valid;
      seen_rd = rd;
      seen_wr_valid = wr_rsp_valid;
      seen_wr = wr_rsp;
    end
  end

  // outputs stay quiet while the reset is applied
  always @(posedge clk) begin
    if (!rst_n && (rob_valid != '0 || bresp_valid != '0 || err_valid || mod_timeout || tag_busy != '0))
      fail("output active during reset");
  end

  // test sequence

  task automatic set_modes(req_mode_e m0, req_mode_e m1, req_mode_e m2);
    req_mode[0] = m0;
    req_mode[1] = m1;
    req_mode[2] = m2;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    #2 rst_n = 1'b0;
    n_resets++;
    // released just after a rising edge, so the next edge is the first one out of reset
    repeat (cycles) @(posedge clk);
    #2 rst_n = 1'b1;
    reset_cycle = cycle;
  endtask

  task automatic release_all();
    for (int t = 0; t < Tags; t++) tags[t].release_now = 1;
  endtask

  task automatic drain(int limit_cycles);
    int waited = 0;
    set_modes(ReqIdle, ReqIdle, ReqIdle);
    mem_mode = MemNormal;
    while (busy_tags() != 0 && waited < limit_cycles) begin
      release_all();
      @(posedge clk);
      waited++;
    end
    if (busy_tags() != 0) fail($sformatf("%0d tags still busy after draining", busy_tags()));
  endtask

  // frees tags of the first two requesters one at a time until the third one is granted
  task automatic serve_third(output int frees_before);
    int waited;
    int held_before;
    frees_before = 0;
    held_before  = held[2];
    while (held[2] == held_before && frees_before < 10) begin
      int candidates[$];
      int t;
      for (int i = 0; i < Tags; i++)
      if (tags[i].busy && tags[i].owner != 2) candidates.push_back(i);
      t = candidates[$urandom_range(0, candidates.size()-1)];
      tags[t].release_now = 1;
      tags[t].ready_cycle = 0;
      waited = 0;
      while (tags[t].busy && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      frees_before++;
      repeat (3) @(posedge clk);
    end
    if (held[2] == held_before || frees_before > 3) begin
      fail($sformatf("third requester waited %0d frees for a tag", frees_before));
    end
  endtask

  // two requesters fill all tags, a third arrives and is served within three frees
  task automatic fairness_phase();
    int waited;
    int frees_before;
    set_modes(ReqSaturate, ReqSaturate, ReqIdle);
    mem_mode = MemHold;
    stuck_percent = 0;
    junk_percent = 0;
    waited = 0;
    while ((held[0] < Cap || held[1] < Cap) && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (held[0] != Cap || held[1] != Cap) begin
      fail($sformatf("two busy requesters reached %0d and %0d tags", held[0], held[1]));
    end
    repeat (20) @(posedge clk);
    if (held[0] != Cap || held[1] != Cap || busy_tags() != Tags) fail("cap not held");
    req_mode[2] = ReqSaturate;
    repeat (5) @(posedge clk);
    if (held[2] != 0) fail("third requester granted with no tag free");
    serve_third(frees_before);
    fair_frees = frees_before;
    // everyone saturating, tags turning over, responses on every port every cycle they can
    mem_mode = MemNormal;
    read_percent = 100;
    write_percent = 100;
    repeat (3000) @(posedge clk);
    read_percent  = 70;
    write_percent = 50;
    drain(3000);
  endtask

  // tags a requester holds when all three saturate: the tags split in proportion to the
  // weights, with a requester whose part exceeds the cap held at the cap
  function automatic void weighted_split(output real part[Reqs]);
    bit capped[Reqs];
    real left = real'(Tags);
    bit changed = 1;
    for (int r = 0; r < Reqs; r++) capped[r] = 0;
    while (changed) begin
      int sum = 0;
      changed = 0;
      for (int r = 0; r < Reqs; r++) if (!capped[r]) sum += weight_of(r);
      for (int r = 0; r < Reqs; r++) begin
        if (capped[r]) part[r] = real'(Cap);
        else part[r] = left * real'(weight_of(r)) / real'(sum);
      end
      for (int r = 0; r < Reqs; r++) begin
        if (!capped[r] && part[r] > real'(Cap)) begin
          capped[r] = 1;
          left -= real'(Cap);
          changed = 1;
        end
      end
    end
  endfunction

  // weights 4:2:1: the cap still holds two busy requesters, a third is still served within
  // three frees, and with all three saturating the tags split by weight
  task automatic weighted_phase();
    int waited;
    int frees_before;
    real part[Reqs];
    longint sum[Reqs];
    int samples;
    @(negedge clk);
    sw_cfg.weight[0] = 8'd4;
    sw_cfg.weight[1] = 8'd2;
    sw_cfg.weight[2] = 8'd1;
    set_modes(ReqSaturate, ReqSaturate, ReqIdle);
    mem_mode = MemHold;
    stuck_percent = 0;
    junk_percent = 0;
    waited = 0;
    while ((held[0] < Cap || held[1] < Cap) && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (held[0] != Cap || held[1] != Cap) begin
      fail($sformatf("two weighted requesters reached %0d and %0d tags", held[0], held[1]));
    end
    req_mode[2] = ReqSaturate;
    repeat (5) @(posedge clk);
    if (held[2] != 0) fail("third weighted requester granted with no tag free");
    serve_third(frees_before);
    weighted_frees = frees_before;
    mem_mode = MemNormal;
    read_percent = 100;
    write_percent = 100;
    repeat (500) @(posedge clk);
    for (int r = 0; r < Reqs; r++) sum[r] = 0;
    samples = 0;
    repeat (4000) begin
      @(posedge clk);
      for (int r = 0; r < Reqs; r++) sum[r] += held[r];
      samples++;
    end
    weighted_split(part);
    for (int r = 0; r < Reqs; r++) begin
      held_mean[r] = real'(sum[r]) / real'(samples);
      if (held_mean[r] < part[r] - real'(Tags) / 16.0 || held_mean[r] > part[r] + real'(Tags) / 16.0) begin
        fail($sformatf(
             "requester %0d held %.2f tags on average at weight %0d, expected %.2f",
             r,
             held_mean[r],
             weight_of(
                 r
             ),
             part[r]
             ));
      end
    end
    read_percent  = 70;
    write_percent = 50;
    drain(3000);
  endtask

  task automatic random_phase(int cycles, int resets);
    int chunk = cycles / (resets + 1);
    set_modes(ReqRandom, ReqRandom, ReqRandom);
    mem_mode = MemNormal;
    stuck_percent = 2;
    junk_percent = 10;
    mod_percent = 20;
    long_percent = 2;
    for (int i = 0; i <= resets; i++) begin
      @(negedge clk);
      for (int r = 0; r < Reqs; r++) begin
        req_percent[r]   = $urandom_range(10, 100);
        sw_cfg.weight[r] = 8'($urandom_range(0, 8));
      end
      repeat (chunk) @(posedge clk);
      if (i < resets) apply_reset($urandom_range(1, 3));
    end
  endtask

  // timers off with stuck tags, then on again
  task automatic timer_off_phase();
    sw_cfg.mem_timeout = '0;
    stuck_percent = 20;
    set_modes(ReqRandom, ReqRandom, ReqRandom);
    repeat (2000) @(posedge clk);
    stuck_percent = 0;
    set_modes(ReqIdle, ReqIdle, ReqIdle);
    repeat (50) @(posedge clk);
    @(negedge clk);
    sw_cfg.mem_timeout = 20'(MemTimeout);
    timer_on_cycle = cycle + 1;
    repeat (MemTimeout + 2 * Tags) @(posedge clk);
    drain(3000);
  endtask

  // responses for tags that are all free
  task automatic stale_phase();
    set_modes(ReqIdle, ReqIdle, ReqIdle);
    drain(3000);
    stale_mode = 1;
    repeat (200) @(posedge clk);
    stale_mode = 0;
    repeat (5) @(posedge clk);
  endtask

  // Containment. The phase drives the tracker itself and checks every delivery against a model
  // of each tag: beats in order, each index once, memory data only for beats the memory sent
  // before the fence, SLVERR for the rest, and a tag freed only when its rule allows.

  typedef struct {
    bit busy;
    int owner;
    bit write;
    int port;
    int len;
    int slot;
    bit issued;
    bit dropped;
    bit failed;
    bit cleared;
    int mem_sent;
    int next_beat;
    int n_bresp;
    bit bresp_error;
    bit reported;
    longint issue_cycle;
    bit timeout_due;
    longint report_cycle;
  } ctag_s;

  ctag_s ct[Tags];
  int unsigned n_error_beats;
  int unsigned n_error_bresps;
  int unsigned n_orphan_frees;
  int unsigned n_dropped;
  int unsigned n_held_frees;
  int unsigned n_partial;
  int unsigned n_bad_rlast;
  int unsigned n_orphan_timeouts;
  int unsigned n_issue_timeouts;
  int unsigned n_queued_untimed;
  int orphan_timeout_port = -1;
  int issue_timer_port = -1;
  logic [Tags-1:0] busy_seen = '0;

  function automatic bit ct_complete(int t);
    return ct[t].write ? (ct[t].n_bresp == 1) : (ct[t].next_beat == ct[t].len + 1);
  endfunction

  function automatic bit ct_answered(int t);
    return ct[t].mem_sent == (ct[t].write ? 1 : ct[t].len + 1);
  endfunction

  always @(posedge clk) begin
    if (contain_mode && rst_n) begin
      for (int r = 0; r < Reqs; r++) begin
        if ((req_fence[r] || req_clear[r]) && (rob_valid[r] != '0 || bresp_valid[r] != '0 || tag_gnt[r]))
          fail($sformatf("requester %0d is fenced and sees a response or a grant", r));
        for (int m = 0; m < Ports; m++) begin
          if (rob_valid[r][m]) begin
            automatic int t = -1;
            for (int k = 0; k < Tags; k++) begin
              if (ct[k].busy && ct[k].owner == r && !ct[k].write && ct[k].port == m &&
                  ct[k].slot == int'(rob_slot[r][m])) t = k;
            end
            if (t < 0) begin
              fail($sformatf("read beat to %0d port %0d for slot %0d with no burst", r, m, rob_slot[r][m]));
            end else begin
              if (int'(rob_beat[r][m]) != ct[t].next_beat || ct[t].next_beat > ct[t].len)
                fail($sformatf("tag %0d beat %0d, expected %0d of %0d", t, rob_beat[r][m],
                               ct[t].next_beat, ct[t].len + 1));
              if (ct[t].next_beat < ct[t].mem_sent) begin
                if (rob_resp[r][m] == RespSlverr) fail($sformatf("tag %0d beat %0d sent by memory is SLVERR", t, ct[t].next_beat));
              end else if (!ct[t].failed || rob_resp[r][m] !== RespSlverr || rob_data[r][m] !== '0) begin
                fail($sformatf("tag %0d beat %0d not sent by memory, resp %0d", t, ct[t].next_beat, rob_resp[r][m]));
              end else begin
                n_error_beats++;
              end
              ct[t].next_beat++;
            end
          end
          if (bresp_valid[r][m]) begin
            automatic int t = int'(bresp_tag[r][m]);
            if (!ct[t].busy || ct[t].owner != r || !ct[t].write || ct[t].port != m) begin
              fail($sformatf("write response to %0d port %0d for tag %0d", r, m, t));
            end else begin
              ct[t].n_bresp++;
              if (ct[t].n_bresp > 1) fail($sformatf("tag %0d answered twice", t));
              if (ct[t].mem_sent == 0) begin
                if (!ct[t].failed || bresp_resp[r][m] !== RespSlverr) fail($sformatf("tag %0d: response not from memory", t));
                n_error_bresps++;
              end
            end
          end
        end
      end
      for (int t = 0; t < Tags; t++) begin
        if (busy_seen[t] && !tag_busy[t]) begin
          bit allowed;
          if (!ct[t].busy) begin
            fail($sformatf("tag %0d freed with no burst", t));
          end else begin
            // a dropped burst is freed after its error completion, an issued one after the
            // memory's answer, and a held or stuck one by a clear
            if (ct[t].cleared) begin
              allowed = 1;
            end else if (ct[t].dropped) begin
              allowed = !ct[t].failed || ct_complete(t);
            end else if (ct[t].issued) begin
              allowed = ct_answered(t) && !ct[t].failed;
            end else begin
              allowed = 0;
            end
            if (!allowed) fail($sformatf("tag %0d freed too early", t));
          end
          ct[t].busy = 0;
        end
      end
      for (int r = 0; r < Reqs; r++) begin
        if (tag_gnt[r]) begin
          automatic int t = int'(tag_id[r]);
          if (ct[t].busy) fail($sformatf("tag %0d granted while busy", t));
          ct[t] = '{default: 0};
          ct[t].busy = 1;
          ct[t].owner = r;
          ct[t].write = tag_write[r];
          ct[t].port = int'(tag_port[r]);
          ct[t].slot = int'(tag_slot[r]);
        end
      end
      busy_seen = tag_busy;
      // only an issued burst of a fenced requester on the port under test may time out, or an
      // issued burst that the memory of the timer round leaves unanswered
      if (err_valid && issue_timer_port >= 0) begin
        automatic int t = int'(err.info);
        if (err.cause != ErrMemTimeout || err.port != PortMem0 + PortIdBits'(issue_timer_port) ||
            t >= Tags) begin
          fail("memory timeout of another port in the timer round");
        end else if (!ct[t].busy || !ct[t].issued || !ct[t].timeout_due || ct[t].reported) begin
          fail($sformatf("memory timeout for tag %0d, which is not an unanswered issued burst", t));
        end else begin
          ct[t].reported = 1;
        end
      end else if (err_valid) begin
        automatic int t = int'(err.info);
        if (orphan_timeout_port < 0 || err.cause != ErrMemTimeout ||
            err.port != PortMem0 + PortIdBits'(orphan_timeout_port) || t >= Tags) begin
          fail("memory timeout during containment");
        end else if (!ct[t].busy || !ct[t].issued || ct[t].port != orphan_timeout_port ||
                     !req_fence[ct[t].owner] || ct[t].reported) begin
          fail($sformatf("memory timeout for tag %0d, which is not an unanswered orphaned burst", t));
        end else begin
          ct[t].reported = 1;
          n_orphan_timeouts++;
        end
      end
    end
  end

  // one tag, with the request held until the grant
  task automatic ct_get(int r, bit write, int port, int len, output int t);
    int waited = 0;
    @(negedge clk);
    tag_req[r] = 1'b1;
    tag_write[r] = write;
    tag_port[r] = MemPortBits'(port);
    tag_slot[r] = SlotBits'(0);
    // a slot no busy read of the requester uses
    for (int s = 0; s < 32; s++) begin
      bit used = 0;
      for (int k = 0; k < Tags; k++) if (ct[k].busy && ct[k].owner == r && !ct[k].write && ct[k].slot == s) used = 1;
      if (!used) begin
        tag_slot[r] = SlotBits'(s);
        break;
      end
    end
    do begin
      @(posedge clk);
      waited++;
      if (waited > 200) $fatal(1, "tb_crn_tracker: no tag for requester %0d", r);
    end while (!tag_gnt[r]);
    t = int'(tag_id[r]);
    #1 ct[t].len = len;
    @(negedge clk);
    tag_req[r] = 1'b0;
  endtask

  // bridge reports, one per port and cycle
  task automatic ct_report(int tags_in[$], bit drop);
    while (tags_in.size() != 0) begin
      @(negedge clk);
      issue_valid = '0;
      for (int m = 0; m < Ports; m++) begin
        foreach (tags_in[i]) begin
          int t = tags_in[i];
          if (ct[t].port == m) begin
            issue_valid[m] = 1'b1;
            issue_tag[m] = TagBits'(t);
            issue_len[m] = BeatBits'(ct[t].len);
            issue_drop[m] = drop;
            if (drop) begin
              ct[t].dropped = 1;
              ct[t].failed = !req_fence[ct[t].owner];
              n_dropped++;
            end else begin
              ct[t].issued = 1;
              ct[t].issue_cycle = cycle;
            end
            tags_in.delete(i);
            break;
          end
        end
      end
    end
    @(negedge clk);
    issue_valid = '0;
    issue_drop = '0;
  endtask

  // memory responses: up to "beats" more read beats for each tag, or its write response;
  // the model counts only responses of ports that are not fenced
  task automatic ct_answer(int tags_in[$], int beats);
    bit more = 1;
    int budget[int];
    foreach (tags_in[i]) budget[tags_in[i]] = beats;
    while (more) begin
      @(negedge clk);
      more = 0;
      rd_valid = '0;
      wr_rsp_valid = '0;
      for (int m = 0; m < Ports; m++) begin
        foreach (tags_in[i]) begin
          int t = tags_in[i];
          if (ct[t].port != m || budget[t] == 0 || ct_answered(t) || ct[t].write) continue;
          rd_valid[m] = 1'b1;
          rd[m].id = MemIdBits'(t);
          rd[m].data = random_data();
          rd[m].resp = RespOkay;
          rd[m].last = (ct[t].mem_sent == ct[t].len);
          budget[t]--;
          if (!mem_fence[m]) ct[t].mem_sent++;
          else budget[t] = 0;
          more = 1;
          break;
        end
        foreach (tags_in[i]) begin
          int t = tags_in[i];
          if (ct[t].port != m || budget[t] == 0 || ct_answered(t) || !ct[t].write) continue;
          wr_rsp_valid[m] = 1'b1;
          wr_rsp[m].id = MemIdBits'(t);
          wr_rsp[m].resp = RespOkay;
          budget[t] = 0;
          if (!mem_fence[m]) ct[t].mem_sent = 1;
          more = 1;
          break;
        end
      end
    end
    @(negedge clk);
    rd_valid = '0;
    wr_rsp_valid = '0;
  endtask

  // a memory that breaks RLAST on port m: an early last on a burst, or every beat of a burst
  // without a last, and in both cases two beats more, which must be dropped
  task automatic ct_bad_rlast(int t, bit early);
    // the beats the memory counts as the burst's, then two beats more
    int sent = early ? $urandom_range(1, ct[t].len) : ct[t].len + 1;
    for (int i = 0; i < sent + 2; i++) begin
      int m = ct[t].port;
      @(negedge clk);
      rd_valid = '0;
      rd_valid[m] = 1'b1;
      rd[m].id = MemIdBits'(t);
      rd[m].data = random_data();
      rd[m].resp = RespOkay;
      rd[m].last = early && (i == sent - 1);
      if (i < sent) ct[t].mem_sent++;
    end
    @(negedge clk);
    rd_valid = '0;
    n_bad_rlast++;
  endtask

  task automatic ct_wait(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // port f fenced with reads and writes outstanding on all four ports
  task automatic ct_memory_round(int f);
    int all[$], issued[$], waiting[$], partial[$], held[$], others[$];
    int t;
    int waited;
    for (int i = 0; i < ((Tags >= 64) ? 24 : Tags - 4); i++) begin
      int port = (i < 8) ? (i % Ports) : $urandom_range(0, Ports - 1);
      if (i % 6 == 0) port = f;
      ct_get(i % 2, $urandom_range(0, 2) == 0, port, $urandom_range(0, 15), t);
      all.push_back(t);
    end
    foreach (all[i]) begin
      if (i % 4 == 3) waiting.push_back(all[i]);
      else issued.push_back(all[i]);
    end
    ct_report(issued, 0);
    // RLAST broken on two reads of the port that will fail
    begin
      int bad = 0;
      foreach (issued[i]) begin
        t = issued[i];
        if (bad < 2 && ct[t].port == f && !ct[t].write && ct[t].len >= 2) begin
          ct_bad_rlast(t, bad == 0);
          bad++;
        end
      end
    end
    // partial bursts on every port, some of them complete
    foreach (issued[i]) if ($urandom_range(0, 1) && ct[issued[i]].mem_sent == 0) partial.push_back(issued[i]);
    ct_answer(partial, $urandom_range(1, 8));
    foreach (issued[i]) if (!ct[issued[i]].write && ct[issued[i]].mem_sent > 0 && !ct_answered(issued[i])) n_partial++;
    ct_wait(3);

    @(negedge clk);
    mem_fence[f] = 1'b1;
    foreach (all[i]) begin
      t = all[i];
      if (ct[t].port == f && ct[t].issued && !ct_answered(t)) begin
        ct[t].failed = 1;
        held.push_back(t);
      end
    end
    // the failed memory keeps answering, and every answer must be dropped
    ct_answer(issued, 4);
    // the other ports answer everything, and the bursts that waited are issued there
    foreach (all[i]) if (ct[all[i]].port != f) others.push_back(all[i]);
    begin
      int other_waiting[$], fenced_waiting[$];
      foreach (waiting[i]) begin
        if (ct[waiting[i]].port == f) fenced_waiting.push_back(waiting[i]);
        else other_waiting.push_back(waiting[i]);
      end
      ct_report(other_waiting, 0);
      ct_report(fenced_waiting, 1);
    end
    ct_answer(others, 16);

    // quiet is sampled in the middle of its cycle, and the beats of that cycle are counted at
    // the edge that ends it
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > 2000) $fatal(1, "tb_crn_tracker: port %0d never quiet", f);
    end while (!mem_quiet[f]);
    @(posedge clk);
    #1;
    foreach (held[i]) begin
      t = held[i];
      if (!ct_complete(t)) fail($sformatf("port %0d quiet with tag %0d incomplete (write %0d, len %0d, sent %0d, next %0d, responses %0d)", f, t, ct[t].write, ct[t].len, ct[t].mem_sent, ct[t].next_beat, ct[t].n_bresp));
      if (!tag_busy[t]) fail($sformatf("held tag %0d freed before the clear", t));
    end
    ct_wait($urandom_range(1, 20));

    @(negedge clk);
    mem_clear[f] = 1'b1;
    foreach (held[i]) ct[held[i]].cleared = 1;
    n_held_frees += held.size();
    ct_wait($urandom_range(1, 4));
    @(negedge clk);
    mem_clear[f] = 1'b0;
    mem_fence[f] = 1'b0;
    ct_wait(Tags + 10);
    foreach (all[i]) begin
      t = all[i];
      if (ct[t].busy || tag_busy[t]) fail($sformatf("tag %0d still busy after port %0d was cleared", t, f));
      if (!ct_complete(t)) fail($sformatf("tag %0d of port %0d never completed", t, ct[t].port));
      if (ct[t].failed && !ct[t].cleared && !ct[t].dropped) fail($sformatf("tag %0d failed but not held", t));
    end
  endtask

  // requester q fenced with bursts issued, waiting and stuck in its bridge
  task automatic ct_requester_round(int q);
    int mine[$], theirs[$], issued[$], dropped[$], stuck[$], everything[$];
    int other = (q + 1) % Reqs;
    int t;
    int waited;
    for (int i = 0; i < ((Cap > 12) ? 12 : Cap - 1); i++) begin
      ct_get(q, $urandom_range(0, 2) == 0, i % Ports, $urandom_range(0, 15), t);
      mine.push_back(t);
      ct_get(other, $urandom_range(0, 2) == 0, $urandom_range(0, Ports - 1), $urandom_range(0, 15), t);
      theirs.push_back(t);
    end
    foreach (mine[i]) begin
      if (i % 3 == 0) issued.push_back(mine[i]);
      else if (i % 3 == 1) dropped.push_back(mine[i]);
      else stuck.push_back(mine[i]);
    end
    ct_report(issued, 0);
    ct_report(theirs, 0);
    ct_answer(issued, 2);

    @(negedge clk);
    req_fence[q] = 1'b1;
    // a request of the fenced requester is never granted
    tag_req[q] = 1'b1;
    tag_write[q] = 1'b0;
    tag_port[q] = '0;
    ct_wait(2);
    if (!req_quiet[q]) fail($sformatf("requester %0d not quiet while fenced", q));
    ct_report(dropped, 1);
    everything = issued;
    foreach (theirs[i]) everything.push_back(theirs[i]);
    ct_answer(everything, 16);
    ct_wait(Tags + 10);
    foreach (issued[i]) if (ct[issued[i]].busy) fail($sformatf("orphaned tag %0d not freed by its answer", issued[i]));
    foreach (dropped[i]) if (ct[dropped[i]].busy) fail($sformatf("dropped tag %0d not freed", dropped[i]));
    foreach (stuck[i]) if (!ct[stuck[i]].busy) fail($sformatf("tag %0d freed before the clear", stuck[i]));
    foreach (theirs[i]) if (!ct_complete(theirs[i])) fail($sformatf("tag %0d of requester %0d not completed", theirs[i], other));
    n_orphan_frees += issued.size() + dropped.size();

    @(negedge clk);
    req_clear[q] = 1'b1;
    foreach (stuck[i]) ct[stuck[i]].cleared = 1;
    ct_wait($urandom_range(1, 4));
    @(negedge clk);
    req_clear[q] = 1'b0;
    req_fence[q] = 1'b0;
    // the request left up is granted in the first cycle after the clear
    @(posedge clk);
    if (!tag_gnt[q]) fail($sformatf("requester %0d not granted in the first cycle after its clear", q));
    t = int'(tag_id[q]);
    @(negedge clk);
    tag_req[q] = 1'b0;
    ct[t].len = 0;
    ct_report('{t}, 0);
    ct_answer('{t}, 1);
    ct_wait(Tags + 10);
    foreach (stuck[i]) if (ct[stuck[i]].busy) fail($sformatf("stuck tag %0d not freed by the clear", stuck[i]));
    if (tag_busy != '0) fail($sformatf("tags still busy after requester %0d was cleared: %h", q, tag_busy));
  endtask

  // Memory port p is taken by the sequencer while requester q has reads on it that wait for
  // their error completion, and q is fenced in the next cycle. Orphaning must end those
  // completions, so p is quiet although the tracker never completes to q.
  task automatic ct_orphan_pending_round(int q, int p);
    int mine[$];
    int t;
    int waited;
    int waiting_at_fence;
    for (int i = 0; i < 6; i++) begin
      ct_get(q, 1'b0, p, 15, t);
      mine.push_back(t);
    end
    ct_report(mine, 0);
    ct_wait(2);

    @(negedge clk);
    mem_fence[p] = 1'b1;
    foreach (mine[i]) ct[mine[i]].failed = 1;
    @(negedge clk);
    req_fence[q] = 1'b1;
    waiting_at_fence = 0;
    foreach (mine[i]) if (!ct_complete(mine[i])) waiting_at_fence++;
    if (waiting_at_fence < 2) fail($sformatf("only %0d error completions wait when requester %0d is fenced", waiting_at_fence, q));
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > 1) begin
        fail($sformatf("port %0d not quiet in the cycle after requester %0d was fenced", p, q));
        break;
      end
    end while (!mem_quiet[p]);
    foreach (mine[i]) if (!tag_busy[mine[i]]) fail($sformatf("orphaned tag %0d freed before the clear of port %0d", mine[i], p));

    @(negedge clk);
    mem_clear[p] = 1'b1;
    foreach (mine[i]) ct[mine[i]].cleared = 1;
    ct_wait(2);
    @(negedge clk);
    mem_clear[p] = 1'b0;
    mem_fence[p] = 1'b0;
    ct_wait(Tags + 10);
    foreach (mine[i]) if (ct[mine[i]].busy) fail($sformatf("tag %0d still busy after port %0d was cleared", mine[i], p));
    @(negedge clk);
    req_clear[q] = 1'b1;
    ct_wait(2);
    @(negedge clk);
    req_clear[q] = 1'b0;
    req_fence[q] = 1'b0;
    ct_wait(4);
    if (tag_busy != '0) fail($sformatf("tags still busy after requester %0d was cleared: %h", q, tag_busy));
    n_held_frees += mine.size();
  endtask

  // Requester q alone has bursts issued on memory port p, which stops answering, and q is
  // fenced. The issued orphaned bursts must still time out, so p is contained and its clear
  // frees them.
  task automatic ct_orphan_timeout_round(int q, int p);
    int mine[$], queued[$];
    int t;
    int waited;
    int reports;
    for (int i = 0; i < 4; i++) begin
      ct_get(q, i % 2, p, $urandom_range(0, 15), t);
      mine.push_back(t);
    end
    for (int i = 0; i < 2; i++) begin
      ct_get(q, 1'b0, p, 3, t);
      queued.push_back(t);
    end
    ct_report(mine, 0);

    @(negedge clk);
    req_fence[q] = 1'b1;
    orphan_timeout_port = p;
    waited = 0;
    do begin
      @(negedge clk);
      reports = 0;
      foreach (mine[i]) reports += ct[mine[i]].reported;
      if (++waited > int'(sw_cfg.mem_timeout) + 2 * Tags + 10) begin
        fail($sformatf("%0d of %0d orphaned bursts on port %0d timed out", reports, mine.size(), p));
        break;
      end
    end while (reports != mine.size());

    // the containment of the memory port
    @(negedge clk);
    mem_fence[p] = 1'b1;
    foreach (mine[i]) ct[mine[i]].failed = 1;
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > 2 * Tags) begin
        fail($sformatf("port %0d not quiet after its timeout", p));
        break;
      end
    end while (!mem_quiet[p]);
    ct_report(queued, 1);
    @(negedge clk);
    mem_clear[p] = 1'b1;
    foreach (mine[i]) ct[mine[i]].cleared = 1;
    ct_wait(2);
    @(negedge clk);
    mem_clear[p] = 1'b0;
    mem_fence[p] = 1'b0;
    ct_wait(Tags + 10);
    foreach (mine[i]) if (ct[mine[i]].busy) fail($sformatf("timed out tag %0d not freed by the clear of port %0d", mine[i], p));
    foreach (queued[i]) if (ct[queued[i]].busy) fail($sformatf("dropped tag %0d not freed", queued[i]));
    orphan_timeout_port = -1;
    @(negedge clk);
    req_clear[q] = 1'b1;
    ct_wait(2);
    @(negedge clk);
    req_clear[q] = 1'b0;
    req_fence[q] = 1'b0;
    ct_wait(4);
    if (tag_busy != '0) fail($sformatf("tags still busy after requester %0d was cleared: %h", q, tag_busy));
  endtask

  // the cycle in the middle of which the report is seen
  always @(negedge clk) begin
    if (contain_mode && rst_n && err_valid === 1'b1 && int'(err.info) < Tags) begin
      ct[int'(err.info)].report_cycle = cycle;
    end
  end

  // Reads and writes wait on port p for three limits before their bridge reports them, and must
  // not time out meanwhile. Then they are reported one at a time. The memory answers half of
  // them at once, and each of the others must be reported in the cycle the scan gives, in the
  // window of L+1 to L+64 cycles after its report. The port's containment then frees them.
  task automatic ct_issue_timer_round(int p);
    int all[$], unanswered[$], answered[$];
    int t;
    int waited;
    int reports;
    int limit = int'(sw_cfg.mem_timeout);
    for (int i = 0; i < 6; i++) begin
      ct_get(i % Reqs, i % 3 == 0, p, $urandom_range(0, 15), t);
      all.push_back(t);
      if (i % 2 == 0) unanswered.push_back(t);
      else answered.push_back(t);
    end
    ct_wait(3 * limit);
    foreach (all[i]) if (!tag_busy[all[i]]) fail($sformatf("queued tag %0d freed", all[i]));
    n_queued_untimed += all.size();

    issue_timer_port = p;
    foreach (unanswered[i]) ct[unanswered[i]].timeout_due = 1;
    foreach (all[i]) begin
      ct_report('{all[i]}, 0);
      if (!ct[all[i]].timeout_due) ct_answer('{all[i]}, 16);
      ct_wait($urandom_range(0, 2 * Tags));
    end
    waited = 0;
    do begin
      @(negedge clk);
      reports = 0;
      foreach (unanswered[i]) reports += ct[unanswered[i]].reported;
      if (++waited > limit + 2 * Tags + 10) begin
        fail($sformatf("%0d of %0d unanswered bursts on port %0d timed out", reports, unanswered.size(), p));
        break;
      end
    end while (reports != unanswered.size());

    // the scan reads tag t in the cycles after reset that are t modulo Tags
    foreach (unanswered[i]) begin
      longint first;
      longint since;
      longint expected;
      t = unanswered[i];
      first = ct[t].issue_cycle + ((limit > 2) ? longint'(limit - 1) : 1);
      since = first - reset_cycle;
      expected = first + (longint'(t) - since % Tags + Tags) % Tags + 2;
      if (!ct[t].reported) continue;
      if (ct[t].report_cycle != expected) begin
        fail($sformatf("tag %0d issued in cycle %0d reported in cycle %0d, expected %0d", t,
                       ct[t].issue_cycle, ct[t].report_cycle, expected));
      end else if (ct[t].report_cycle < ct[t].issue_cycle + limit + 1 ||
                   ct[t].report_cycle > ct[t].issue_cycle + limit + 64) begin
        fail($sformatf("tag %0d reported %0d cycles after its issue", t,
                       ct[t].report_cycle - ct[t].issue_cycle));
      end else begin
        n_issue_timeouts++;
      end
    end
    foreach (answered[i]) if (ct[answered[i]].busy) fail($sformatf("answered tag %0d not freed", answered[i]));

    @(negedge clk);
    mem_fence[p] = 1'b1;
    foreach (unanswered[i]) ct[unanswered[i]].failed = 1;
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > 2 * Tags + 40) begin
        fail($sformatf("port %0d not quiet after its timeouts", p));
        break;
      end
    end while (!mem_quiet[p]);
    @(negedge clk);
    mem_clear[p] = 1'b1;
    foreach (unanswered[i]) ct[unanswered[i]].cleared = 1;
    ct_wait(2);
    @(negedge clk);
    mem_clear[p] = 1'b0;
    mem_fence[p] = 1'b0;
    ct_wait(Tags + 10);
    issue_timer_port = -1;
    foreach (all[i]) begin
      t = all[i];
      if (ct[t].busy || tag_busy[t]) fail($sformatf("tag %0d still busy after port %0d was cleared", t, p));
      if (!ct_complete(t)) fail($sformatf("tag %0d of port %0d never completed", t, p));
    end
  endtask

  task automatic contain_phase();
    set_modes(ReqIdle, ReqIdle, ReqIdle);
    drain(3000);
    @(negedge clk);
    contain_mode = 1;
    tag_req = '0;
    rd_valid = '0;
    wr_rsp_valid = '0;
    mod_open = 1'b0;
    mod_close = 1'b0;
    sw_cfg.mem_timeout = 20'(400);
    for (int t = 0; t < Tags; t++) ct[t] = '{default: 0};
    apply_reset(2);
    busy_seen = '0;
    for (int f = 0; f < Ports; f++) ct_memory_round(f);
    for (int q = 0; q < Reqs; q++) ct_requester_round(q);
    ct_memory_round($urandom_range(0, Ports - 1));
    ct_orphan_pending_round(0, 1 % Ports);
    ct_orphan_pending_round($urandom_range(0, Reqs - 1), $urandom_range(0, Ports - 1));
    ct_orphan_timeout_round(0, 2 % Ports);
    ct_orphan_timeout_round($urandom_range(0, Reqs - 1), $urandom_range(0, Ports - 1));
    ct_issue_timer_round(3 % Ports);
    ct_issue_timer_round($urandom_range(0, Ports - 1));
    $display("tb_crn_tracker: containment %0d error beats, %0d error responses, %0d dropped bursts, %0d partial bursts",
             n_error_beats, n_error_bresps, n_dropped, n_partial);
    $display("tb_crn_tracker: containment %0d held tags freed by clears, %0d orphaned or dropped tags freed, %0d bursts with RLAST broken",
             n_held_frees, n_orphan_frees, n_bad_rlast);
    $display("tb_crn_tracker: containment %0d orphaned bursts timed out", n_orphan_timeouts);
    $display("tb_crn_tracker: timer rounds %0d bursts queued past the limit untimed, %0d timed out in their cycle",
             n_queued_untimed, n_issue_timeouts);
    if (n_orphan_timeouts == 0 || n_queued_untimed == 0 || n_issue_timeouts == 0 || n_error_beats == 0 || n_error_bresps == 0 || n_dropped == 0 || n_partial == 0 || n_held_frees == 0 ||
        n_bad_rlast == 0)
      fail("a containment case was not reached");
    apply_reset(2);
    contain_mode = 0;
    sw_cfg.mem_timeout = 20'(MemTimeout);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    cycle = 0;
    timer_on_cycle = 0;
    issue_valid = '0;
    issue_tag = '0;
    issue_len = '0;
    issue_drop = '0;
    mem_fence = '0;
    mem_clear = '0;
    req_fence = '0;
    req_clear = '0;
    tag_req = '0;
    tag_write = '0;
    tag_port = '0;
    tag_slot = '0;
    rd_valid = '0;
    rd = '0;
    wr_rsp_valid = '0;
    wr_rsp = '0;
    mod_open = 1'b0;
    mod_port = '0;
    mod_close = 1'b0;
    mod_close_tag = '0;
    sw_cfg = '0;
    sw_cfg.mem_timeout = 20'(MemTimeout);
    sw_cfg.mod_timeout = 20'(ModTimeout);
    set_modes(ReqIdle, ReqIdle, ReqIdle);
    mem_mode = MemNormal;
    stuck_percent = 0;
    junk_percent = 0;
    mod_percent = 0;
    long_percent = 0;
    read_percent = 70;
    write_percent = 50;
    for (int r = 0; r < Reqs; r++) req_percent[r] = 50;
    stale_mode = 0;
    contain_mode = 0;
    // a falling edge, so the asynchronous reset acts before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    fairness_phase();
    weighted_phase();
    random_phase(24000, 3);
    timer_off_phase();
    stale_phase();
    random_phase(6000, 1);
    drain(4000);
    mod_percent = 0;
    repeat (ModTimeout + 20) @(posedge clk);
    contain_phase();

    $display(
        "tb_crn_tracker: %0d grants (%0d cycles with several), %0d read beats, %0d write responses",
        n_grants, n_multi_grants, n_beats, n_bresps);
    $display("tb_crn_tracker: %0d stray responses, %0d timeouts, %0d late completions, %0d resets",
             n_junk, n_timeouts, n_late, n_resets);
    $display("tb_crn_tracker: %0d bursts issued more than %0d cycles after their grant",
             n_long_queued, MemTimeout + Tags);
    $display(
        "tb_crn_tracker: %0d module opens, %0d module timeouts, third requester served after %0d frees",
        n_mod_opens, n_mod_timeouts, fair_frees);
    $display("tb_crn_tracker: %0d cycles with read beats on all %0d ports", n_full_rate, Ports);
    $display(
        "tb_crn_tracker: at weights 4:2:1 the third requester was served after %0d frees, mean held %.2f %.2f %.2f",
        weighted_frees, held_mean[0], held_mean[1], held_mean[2]);
    if (n_timeouts == 0 || n_late == 0 || n_mod_timeouts == 0 || n_multi_grants == 0 || n_junk == 0 ||
        n_full_rate == 0 || n_long_queued == 0) begin
      fail("a scenario was not reached");
    end
    if (errors != 0) $fatal(1, "tb_crn_tracker: %0d errors", errors);
    $display("TEST PASSED crn_tracker seed=%0d", seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_crn_tracker: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
