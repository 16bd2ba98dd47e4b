module tb_crn_regs;
  import crn_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgFull;
  localparam int unsigned Acq = Cfg.acq_ports;
  localparam int unsigned ModTags = Cfg.mod_tags;
  localparam int unsigned EventDepth = Cfg.event_fifo_depth;
  localparam int unsigned ErrlogDepth = Cfg.errlog_depth;
  localparam int unsigned Mem = Cfg.mem_ports;
  localparam int unsigned Pe = Cfg.pe_ports;
  localparam int unsigned Req = Cfg.req_ports;
  localparam int unsigned Tags = Cfg.mem_tags;
  localparam longint WatchdogCycles = 400000;

  // register map of the specification
  typedef enum int {
    Ro,
    Rw,
    W1c,
    Wo
  } access_e;

  typedef struct {
    string name;
    logic [31:0] offset;
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  localparam logic [31:0] StreamBase = 32'h1000;
  localparam logic [31:0] StreamStride = 32'h100;
  localparam logic [31:0] WindowBase = 32'h1_0000;
  localparam logic [31:0] WindowStride = 32'h1000;

  reg_t switch_regs[$];
  reg_t stream_regs[$];

  // statistics block of the specification: kind C counts (32 bits, wrap), Y cycles (32 bits,
  // saturating), E errors (16 bits, saturating)
  localparam logic [31:0] StatsBase = 32'h2000;
  localparam int unsigned StatWords = 1024;

  typedef struct {
    bit used;
    string name;
    int group;
    int width;
    bit saturate;
  } stat_t;

  stat_t stat_map[StatWords];
  int stat_used[$];

  function automatic void add_stat(int word, string name, int group, string kind);
    stat_map[word].used = 1'b1;
    stat_map[word].name = name;
    stat_map[word].group = group;
    stat_map[word].width = (kind == "E") ? 16 : 32;
    stat_map[word].saturate = (kind != "C");
    stat_used.push_back(word);
  endfunction

  function automatic void build_stats_map();
    string acq_names[12] = '{"BULK_BEATS", "PACKETS", "CTL_RESP", "CTL_BARRIER", "CTL_EVENT_HOST",
                             "CTL_EVENT_PE0", "CTL_EVENT_PE1", "PREEMPTIONS", "NO_CREDIT",
                             "SEG_DROPS", "GAP_RECORDS", "GAP_BEATS"};
    string acq_kinds[12] = '{"C", "C", "C", "C", "C", "C", "C", "C", "Y", "C", "C", "C"};
    string mem_names[11] = '{"BURSTS_CIRCUIT", "BURSTS_HOST", "BURSTS_PE0", "BURSTS_PE1",
                             "BEATS_CIRCUIT", "BEATS_HOST", "BEATS_PE0", "BEATS_PE1",
                             "STALL_CYCLES", "WRITE_ERRORS", "READ_ERRORS"};
    string mem_kinds[11] = '{"C", "C", "C", "C", "C", "C", "C", "C", "Y", "E", "E"};
    string req_names[6] = '{"READ_BURSTS", "READ_BEATS", "WRITE_BURSTS", "WRITE_BEATS",
                            "TAG_WAIT", "ERRORS"};
    string req_kinds[6] = '{"C", "C", "C", "C", "Y", "E"};
    string pe_names[5] = '{"BEATS", "PACKETS", "EVENTS", "ABORTS", "GAP_EVENTS"};
    stat_used.delete();
    for (int w = 0; w < int'(StatWords); w++) stat_map[w].used = 1'b0;
    for (int a = 0; a < int'(Acq); a++)
      for (int k = 0; k < 12; k++)
        add_stat(16 * a + k, $sformatf("acq %0d %s", a, acq_names[k]), 0, acq_kinds[k]);
    for (int m = 0; m < int'(Mem); m++)
      for (int k = 0; k < 11; k++)
        add_stat(128 + 16 * m + k, $sformatf("mem %0d %s", m, mem_names[k]), 1, mem_kinds[k]);
    for (int r = 0; r < int'(Req); r++)
      for (int k = 0; k < 6; k++)
        add_stat(256 + 16 * r + k, $sformatf("req %0d %s", r, req_names[k]), 2, req_kinds[k]);
    for (int q = 0; q < int'(Pe); q++)
      for (int k = 0; k < 5; k++)
        add_stat(384 + 16 * q + k, $sformatf("pe %0d %s", q, pe_names[k]), 3, "C");
    for (int x = 0; x < 11; x++) begin
      if (x >= int'(Acq) && x < 8) continue;
      add_stat(512 + 2 * x, $sformatf("ctl %0d MESSAGES", x), 4, "C");
      add_stat(512 + 2 * x + 1, $sformatf("ctl %0d HOLD", x), 4, "Y");
    end
    for (int p = 0; p < 15; p++) add_stat(640 + p, $sformatf("contain %0d CONTAINED", p), 5, "E");
  endfunction

  function automatic void build_map();
    switch_regs = '{
        '{"ID", 32'h000, Ro, 32'h4352_4e53, 32'h0},
        '{"VERSION", 32'h004, Ro, 32'h0001_0001, 32'h0},
        '{"PORTS", 32'h008, Ro, 32'h0000_3248, 32'h0},
        '{"MEM_TOP", 32'h010, Rw, 32'h1000_0000, 32'h1fff_ffff},
        '{"WEIGHTS", 32'h018, Rw, 32'h0001_0204, 32'h00ff_ffff},
        '{"QUOTA", 32'h01c, Rw, 32'h0802_0100, 32'h3fff_ffff},
        '{"MEM_TIMEOUT", 32'h020, Rw, 32'h0000_4000, 32'h000f_ffff},
        '{"MOD_TIMEOUT", 32'h024, Rw, 32'h0000_1000, 32'h000f_ffff},
        '{"BUCKET", 32'h028, Rw, 32'h0000_0414, 32'h0000_0fff},
        '{"IRQ_STATUS", 32'h040, W1c, 32'h0, 32'h1},
        '{"IRQ_ENABLE", 32'h044, Rw, 32'h0, 32'h7},
        '{"ERRLOG_COUNT", 32'h050, Ro, 32'h0, 32'h0},
        '{"ERRLOG_ENTRY", 32'h054, Ro, 32'h0, 32'h0},
        '{"ERRLOG_TIME", 32'h058, Ro, 32'h0, 32'h0},
        '{"EVENT_COUNT", 32'h060, Ro, 32'h0, 32'h0},
        '{"EVENT_LO", 32'h064, Ro, 32'h0, 32'h0},
        '{"EVENT_HI", 32'h068, Ro, 32'h0, 32'h0},
        '{"STREAM_DONE", 32'h070, W1c, 32'h0, 32'h00ff_ffff},
        '{"QUANTUM", 32'h02c, Rw, 32'h0000_0010, 32'h0000_00ff},
        '{"CONTAIN_RESET", 32'h030, Rw, 32'h0000_0040, 32'h0000_ffff},
        '{"PORT_ENABLE", 32'h034, Rw, 32'h0000_7fff, 32'h0000_7fff},
        '{"STATS_SNAPSHOT", 32'h078, Wo, 32'h0, 32'h0}
    };
    for (int a = 0; a < 8; a++) begin
      switch_regs.push_back('{$sformatf("BUCKET_ACQ%0d", a), 32'h080 + 32'(4 * a), Rw, 32'h0000_0414,
                              32'h0000_0fff});
    end
    build_stats_map();
    stream_regs = '{
        '{"CFG", 32'h00, Rw, 32'h0, 32'h0000_1f3f},
        '{"RING_BASE_LO", 32'h04, Rw, 32'h0, 32'hffff_ffff},
        '{"RING_BASE_HI", 32'h08, Rw, 32'h0, 32'h0000_003f},
        '{"RING_SIZE_LO", 32'h0c, Rw, 32'h0, 32'hffff_ffff},
        '{"RING_SIZE_HI", 32'h10, Rw, 32'h0, 32'h0000_003f},
        '{"POST_COUNT", 32'h14, Rw, 32'h0, 32'hffff_ffff},
        '{"COMMIT", 32'h18, Wo, 32'h0, 32'h0},
        '{"COMMIT_STATUS", 32'h1c, Ro, 32'h0, 32'h0},
        '{"CONTROL", 32'h20, Wo, 32'h0, 32'h0},
        '{"STATUS", 32'h24, Ro, 32'h0, 32'h0},
        '{"TRIG_TS_LO", 32'h28, Ro, 32'h0, 32'h0},
        '{"TRIG_TS_HI", 32'h2c, Ro, 32'h0, 32'h0},
        '{"TRIG_ADDR_LO", 32'h30, Ro, 32'h0, 32'h0},
        '{"TRIG_ADDR_HI", 32'h34, Ro, 32'h0, 32'h0},
        '{"LAST_ADDR_LO", 32'h38, Ro, 32'h0, 32'h0},
        '{"LAST_ADDR_HI", 32'h3c, Ro, 32'h0, 32'h0},
        '{"GAP_COUNT", 32'h40, Ro, 32'h0, 32'h0},
        '{"DROP_COUNT", 32'h44, Ro, 32'h0, 32'h0},
        '{"ACCEPTED_LO", 32'h48, Ro, 32'h0, 32'h0},
        '{"ACCEPTED_HI", 32'h4c, Ro, 32'h0, 32'h0},
        '{"DISCARD_COUNT", 32'h50, Ro, 32'h0, 32'h0},
        '{"RING_MASK", 32'h58, Rw, 32'h0, 32'h0000_000f},
        '{"RING_STATUS", 32'h5c, Ro, 32'h0, 32'h0}
    };
    for (int m = 0; m < int'(Mem); m++) begin
      stream_regs.push_back('{$sformatf("RING%0d_BASE_LO", m), 32'h60 + 32'(16 * m), Rw, 32'h0,
                              32'hffff_ffff});
      stream_regs.push_back('{$sformatf("RING%0d_BASE_HI", m), 32'h64 + 32'(16 * m), Rw, 32'h0,
                              32'h0000_003f});
      stream_regs.push_back('{$sformatf("RING%0d_SIZE_LO", m), 32'h68 + 32'(16 * m), Rw, 32'h0,
                              32'hffff_ffff});
      stream_regs.push_back('{$sformatf("RING%0d_SIZE_HI", m), 32'h6c + 32'(16 * m), Rw, 32'h0,
                              32'h0000_003f});
      stream_regs.push_back('{$sformatf("RING%0d_TRIG_LO", m), 32'ha0 + 32'(16 * m), Ro, 32'h0,
                              32'h0});
      stream_regs.push_back('{$sformatf("RING%0d_TRIG_HI", m), 32'ha4 + 32'(16 * m), Ro, 32'h0,
                              32'h0});
      stream_regs.push_back('{$sformatf("RING%0d_LAST_LO", m), 32'ha8 + 32'(16 * m), Ro, 32'h0,
                              32'h0});
      stream_regs.push_back('{$sformatf("RING%0d_LAST_HI", m), 32'hac + 32'(16 * m), Ro, 32'h0,
                              32'h0});
    end
  endfunction

  logic clk;
  logic rst_n;
  crn_lite_req_t reg_req;
  crn_lite_rsp_t reg_rsp;
  logic [2:0] irq;
  logic [Acq-1:0] commit;
  crn_circ_entry_t [Acq-1:0] commit_entry;
  logic [Acq-1:0] commit_busy;
  logic [Acq-1:0] commit_done;
  crn_reject_e [Acq-1:0] commit_reject;
  logic [Acq-1:0] arm;
  logic [Acq-1:0] stop;
  logic [Acq-1:0] flush;
  logic [Acq-1:0][1:0] reg_return;
  crn_stream_state_e [Acq-1:0] state;
  crn_trig_rec_t [Acq-1:0] trig_rec;
  crn_circ_entry_t [Acq-1:0] entry_in_force;
  logic [Acq-1:0] entry_pending;
  logic [Acq-1:0] entry_apply;
  // rings of the entry in force, as the circuit table's entry shows them while nothing is pending
  logic [Acq-1:0][3:0] rings_expected;
  logic [Acq-1:0][63:0] accepted_seq;
  logic [Acq-1:0][31:0] stat_discard;
  logic [Acq-1:0] stop_done;
  logic [Acq-1:0] flush_done;
  logic [Acq-1:0] done_error;
  logic host_req_valid;
  crn_ctl_msg_t host_req_msg;
  logic host_req_ready;
  logic host_rsp_valid;
  crn_ctl_msg_t host_rsp_msg;
  logic host_event_valid;
  crn_ctl_msg_t host_event_msg;
  logic host_event_ready;
  logic mod_open;
  logic [2:0] mod_port;
  logic [1:0] mod_tag;
  logic mod_ready;
  logic mod_close;
  logic [1:0] mod_close_tag;
  logic mod_timeout;
  logic [1:0] mod_timeout_tag;
  logic err_valid;
  crn_err_t err;
  logic errlog_valid;
  logic [63:0] errlog;
  logic errlog_pop;
  logic err_irq;
  crn_sw_cfg_t sw_cfg;
  logic [14:0] port_enable;

  // statistics taps, driven by the testbench
  crn_stat_snap_t stats_snap;
  logic [9:0] stats_rd_word;
  logic [31:0] stats_rd_data;
  logic stats_rd_hit;
  logic stats_rd_ready;
  logic [9:0] stats_wr_word;
  logic stats_wr_hit;
  crn_acq_stat_t [Acq-1:0] st_acq;
  crn_mem_req_t [Mem-1:0] st_mem_req;
  crn_mem_rsp_t [Mem-1:0] st_mem_rsp;
  crn_sub_req_t [Req-1:0] st_sub_req;
  crn_sub_rsp_t [Req-1:0] st_sub_rsp;
  logic [Pe-1:0][DataBits-1:0] st_pe_data;
  crn_pe_side_t [Pe-1:0] st_pe_side;
  logic [Pe-1:0] st_pe_valid;
  crn_barrier_t [Acq-1:0] st_barrier;
  logic [BucketSources-1:0] st_hold;
  logic [Tags-1:0][ReqBits-1:0] st_owner;
  logic [Req-1:0] st_tag_req;
  logic [Req-1:0] st_tag_gnt;
  logic [Acq-1:0] st_resp_take;
  logic [Acq-1:0][2:0] st_event_take;
  logic [Acq-1:0] st_bar_take;
  logic st_host_take;
  logic st_order_take;
  logic st_contain_take;
  logic [14:0] st_contain_start;

  crn_stats #(
      .Cfg(Cfg)
  ) u_stats (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .acq_stat_i     (st_acq),
      .mem_req_i      (st_mem_req),
      .mem_rsp_i      (st_mem_rsp),
      .sub_req_i      (st_sub_req),
      .sub_rsp_i      (st_sub_rsp),
      .pe_data_i      (st_pe_data),
      .pe_side_i      (st_pe_side),
      .barrier_i      (st_barrier),
      .bucket_hold_i  (st_hold),
      .tag_owner_i    (st_owner),
      .tag_req_i      (st_tag_req),
      .tag_gnt_i      (st_tag_gnt),
      .pe_valid_i     (st_pe_valid),
      .resp_take_i    (st_resp_take),
      .event_take_i   (st_event_take),
      .barrier_take_i (st_bar_take),
      .host_req_take_i(st_host_take),
      .order_take_i   (st_order_take),
      .contain_take_i (st_contain_take),
      .contain_start_i(st_contain_start),
      .snap_i         (stats_snap),
      .rd_word_i      (stats_rd_word),
      .rd_data_o      (stats_rd_data),
      .rd_hit_o       (stats_rd_hit),
      .rd_ready_o     (stats_rd_ready),
      .wr_word_i      (stats_wr_word),
      .wr_hit_o       (stats_wr_hit)
  );

  // containment hooks
  logic [Acq-1:0] fence = '0;
  logic [Acq-1:0] quiet;

  crn_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp),
      .irq_o             (irq),
      .commit_o          (commit),
      .commit_entry_o    (commit_entry),
      .commit_busy_i     (commit_busy),
      .commit_done_i     (commit_done),
      .commit_reject_i   (commit_reject),
      .arm_o             (arm),
      .stop_o            (stop),
      .flush_o           (flush),
      .reg_return_i      (reg_return),
      .state_i           (state),
      .trig_rec_i        (trig_rec),
      .accepted_seq_i    (accepted_seq),
      .stat_discard_i    (stat_discard),
      .entry_i           (entry_in_force),
      .entry_pending_i   (entry_pending),
      .entry_apply_i     (entry_apply),
      .stop_done_i       (stop_done),
      .flush_done_i      (flush_done),
      .done_error_i      (done_error),
      .host_req_valid_o  (host_req_valid),
      .host_req_msg_o    (host_req_msg),
      .host_req_ready_i  (host_req_ready),
      .host_rsp_valid_i  (host_rsp_valid),
      .host_rsp_msg_i    (host_rsp_msg),
      .host_event_valid_i(host_event_valid),
      .host_event_msg_i  (host_event_msg),
      .host_event_ready_o(host_event_ready),
      .mod_open_o        (mod_open),
      .mod_port_o        (mod_port),
      .mod_tag_i         (mod_tag),
      .mod_ready_i       (mod_ready),
      .mod_close_o       (mod_close),
      .mod_close_tag_o   (mod_close_tag),
      .mod_timeout_i     (mod_timeout),
      .mod_timeout_tag_i (mod_timeout_tag),
      .err_valid_o       (err_valid),
      .err_o             (err),
      .errlog_valid_i    (errlog_valid),
      .errlog_i          (errlog),
      .errlog_pop_o      (errlog_pop),
      .err_irq_i         (err_irq),
      .sw_cfg_o          (sw_cfg),
      .port_enable_o     (port_enable),
      .stats_snap_o      (stats_snap),
      .stats_rd_word_o   (stats_rd_word),
      .stats_rd_data_i   (stats_rd_data),
      .stats_rd_hit_i    (stats_rd_hit),
      .stats_rd_ready_i  (stats_rd_ready),
      .stats_wr_word_o   (stats_wr_word),
      .stats_wr_hit_i    (stats_wr_hit),
      .fence_i           (fence),
      .quiet_o           (quiet)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned seed;
  int errors;
  longint cycle;
  bit aborted;
  longint reset_at;
  crn_reject_e last_reason[Acq];
  bit err_seen;
  crn_err_t err_seen_value;
  longint measured_out;
  longint measured_back;
  bit measure;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // counted on the falling edge, so that every process reads one value at the rising edge
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // statistics event source: every tap is drawn at random each cycle, all at once when
  // saturating
  int stat_percent;
  bit stat_saturate;
  bit owner_change;
  logic [31:0] snap_data;
  logic [3:0] snap_strb;
  bit snap_armed;
  longint snap_b_cycle;
  longint stat_events;
  longint stat_snapshots;
  longint stat_reads;
  longint stat_live[StatWords];
  longint shadow[StatWords];

  function automatic bit coin();
    return stat_saturate || ($urandom_range(0, 99) < stat_percent);
  endfunction

  function automatic logic [MemIdBits-1:0] random_mem_id(bit circuit);
    return circuit ? {1'b1, 4'b0, 3'($urandom)} : MemIdBits'($urandom_range(0, Tags - 1));
  endfunction

  function automatic crn_opcode_e random_pe_opcode();
    case ($urandom_range(0, 2))
      0: return OpEvent;
      1: return OpGapEvent;
      default: return OpStopDone;
    endcase
  endfunction

  function automatic void drive_stats_idle();
    st_acq = '0;
    st_mem_req = '0;
    st_mem_rsp = '0;
    st_sub_req = '0;
    st_sub_rsp = '0;
    st_pe_data = '0;
    st_pe_side = '0;
    st_pe_valid = '0;
    st_barrier = '0;
    st_hold = '0;
    st_tag_req = '0;
    st_tag_gnt = '0;
    st_resp_take = '0;
    st_event_take = '0;
    st_bar_take = '0;
    st_host_take = 1'b0;
    st_order_take = 1'b0;
    st_contain_take = 1'b0;
    st_contain_start = '0;
  endfunction

  function automatic void drive_stats();
    bit hold_owner;
    drive_stats_idle();
    if (!rst_n || (stat_percent == 0 && !stat_saturate)) return;
    // a tag's owner changes only in a cycle that follows one without a memory handshake
    if (owner_change) begin
      for (int t = 0; t < int'(Tags); t++) st_owner[t] = ReqBits'($urandom_range(0, Req - 1));
    end
    owner_change = !stat_saturate && ($urandom_range(0, 19) == 0);
    hold_owner = owner_change;
    for (int a = 0; a < int'(Acq); a++) begin
      st_acq[a].bulk = coin();
      st_acq[a].packet = coin();
      for (int c = 0; c < CtlClasses; c++) st_acq[a].ctl[c] = coin();
      st_acq[a].preempt = coin();
      st_acq[a].no_credit = coin();
      st_acq[a].seg_drop = coin();
      st_acq[a].gap = coin();
      st_acq[a].gap_beats = stat_saturate ? 7'd64 : coin() ? 7'($urandom_range(1, 64)) : 7'd0;
      st_resp_take[a] = coin();
      for (int c = 0; c < 3; c++) st_event_take[a][c] = coin();
      st_bar_take[a] = coin();
      st_barrier[a].source = crn_barrier_src_e'($urandom_range(0, 3));
      st_hold[a] = coin();
    end
    for (int m = 0; m < int'(Mem); m++) begin
      st_mem_req[m].aw_valid = coin() && !hold_owner;
      st_mem_req[m].aw.id = random_mem_id($urandom_range(0, 1));
      st_mem_req[m].aw.len = 8'($urandom_range(0, 15));
      st_mem_req[m].w_valid = coin();
      st_mem_req[m].ar_valid = coin() && !hold_owner;
      st_mem_req[m].ar.id = random_mem_id(1'b0);
      st_mem_req[m].ar.len = 8'($urandom_range(0, 15));
      st_mem_req[m].b_ready = coin();
      st_mem_req[m].r_ready = coin();
      st_mem_rsp[m].aw_ready = coin();
      st_mem_rsp[m].w_ready = stat_saturate ? 1'b0 : coin();
      st_mem_rsp[m].ar_ready = coin();
      st_mem_rsp[m].b_valid = coin();
      st_mem_rsp[m].b.resp = stat_saturate ? RespSlverr : 2'($urandom);
      st_mem_rsp[m].r_valid = coin();
      st_mem_rsp[m].r.resp = stat_saturate ? RespDecerr : 2'($urandom);
    end
    for (int r = 0; r < int'(Req); r++) begin
      st_sub_req[r].aw_valid = coin();
      st_sub_req[r].aw.len = 8'($urandom_range(0, 255));
      st_sub_req[r].ar_valid = coin();
      st_sub_req[r].ar.len = 8'($urandom_range(0, 255));
      st_sub_req[r].b_ready = coin();
      st_sub_req[r].r_ready = coin();
      st_sub_rsp[r].aw_ready = coin();
      st_sub_rsp[r].ar_ready = coin();
      st_sub_rsp[r].b_valid = coin();
      st_sub_rsp[r].b.resp = stat_saturate ? RespSlverr : 2'($urandom);
      st_sub_rsp[r].r_valid = coin();
      st_sub_rsp[r].r.resp = stat_saturate ? RespSlverr : 2'($urandom);
      st_tag_req[r] = coin();
      st_tag_gnt[r] = !stat_saturate && coin();
    end
    for (int q = 0; q < int'(Pe); q++) begin
      st_pe_valid[q] = coin();
      st_pe_side[q].ctl = $urandom_range(0, 1);
      st_pe_side[q].first = $urandom_range(0, 1);
      st_pe_side[q].last = $urandom_range(0, 1);
      st_pe_side[q].abort = $urandom_range(0, 1);
      st_pe_side[q].stream = 3'($urandom);
      st_pe_data[q] = {$urandom, $urandom, $urandom, $urandom};
      st_pe_data[q][63:58] = random_pe_opcode();
    end
    st_hold[BucketHost] = coin();
    st_host_take = coin();
    st_order_take = coin();
    st_contain_take = coin();
    for (int p = 0; p < 15; p++) st_contain_start[p] = coin();
  endfunction

  always @(negedge clk) drive_stats();

  // reference counts of the specification's events, by word of the statistics block
  function automatic void stat_add(int word, longint inc);
    longint top;
    if (!stat_map[word].used) begin
      fail($sformatf("model counted into unmapped statistics word %0d", word));
      return;
    end
    top = (longint'(1) << stat_map[word].width) - 1;
    stat_live[word] += inc;
    if (stat_live[word] > top) stat_live[word] = stat_map[word].saturate ? top : (stat_live[word] & top);
    if (inc != 0) stat_events++;
  endfunction

  function automatic int mem_source(logic [MemIdBits-1:0] id);
    return id[MemIdBits-1] ? 0 : 1 + int'(st_owner[id[5:0]]);
  endfunction

  function automatic void stat_count_cycle();
    for (int a = 0; a < int'(Acq); a++) begin
      int sent;
      stat_add(16 * a + 0, st_acq[a].bulk);
      stat_add(16 * a + 1, st_acq[a].packet);
      for (int c = 0; c < CtlClasses; c++) stat_add(16 * a + 2 + c, st_acq[a].ctl[c]);
      stat_add(16 * a + 7, st_acq[a].preempt);
      stat_add(16 * a + 8, st_acq[a].no_credit);
      stat_add(16 * a + 9, st_acq[a].seg_drop);
      stat_add(16 * a + 10, st_acq[a].gap);
      stat_add(16 * a + 11, st_acq[a].gap_beats);
      sent = int'(st_resp_take[a]) + $countones(st_event_take[a]) +
          int'(st_bar_take[a] && st_barrier[a].source == BarModule);
      stat_add(512 + 2 * a, sent);
      stat_add(512 + 2 * a + 1, st_hold[a]);
    end
    for (int m = 0; m < int'(Mem); m++) begin
      int base;
      base = 128 + 16 * m;
      if (st_mem_req[m].aw_valid && st_mem_rsp[m].aw_ready) begin
        stat_add(base + mem_source(st_mem_req[m].aw.id), 1);
        stat_add(base + 4 + mem_source(st_mem_req[m].aw.id), st_mem_req[m].aw.len + 1);
      end
      if (st_mem_req[m].ar_valid && st_mem_rsp[m].ar_ready) begin
        stat_add(base + mem_source(st_mem_req[m].ar.id), 1);
        stat_add(base + 4 + mem_source(st_mem_req[m].ar.id), st_mem_req[m].ar.len + 1);
      end
      stat_add(base + 8, (st_mem_req[m].aw_valid && !st_mem_rsp[m].aw_ready) ||
               (st_mem_req[m].w_valid && !st_mem_rsp[m].w_ready) ||
               (st_mem_req[m].ar_valid && !st_mem_rsp[m].ar_ready));
      stat_add(base + 9, st_mem_rsp[m].b_valid && st_mem_req[m].b_ready && (
               st_mem_rsp[m].b.resp == RespSlverr || st_mem_rsp[m].b.resp == RespDecerr));
      stat_add(base + 10, st_mem_rsp[m].r_valid && st_mem_req[m].r_ready && (
               st_mem_rsp[m].r.resp == RespSlverr || st_mem_rsp[m].r.resp == RespDecerr));
    end
    for (int r = 0; r < int'(Req); r++) begin
      int base;
      base = 256 + 16 * r;
      if (st_sub_req[r].ar_valid && st_sub_rsp[r].ar_ready) begin
        stat_add(base + 0, 1);
        stat_add(base + 1, st_sub_req[r].ar.len + 1);
      end
      if (st_sub_req[r].aw_valid && st_sub_rsp[r].aw_ready) begin
        stat_add(base + 2, 1);
        stat_add(base + 3, st_sub_req[r].aw.len + 1);
      end
      stat_add(base + 4, st_tag_req[r] && !st_tag_gnt[r]);
      stat_add(base + 5, int'(st_sub_rsp[r].b_valid && st_sub_req[r].b_ready && (
               st_sub_rsp[r].b.resp == RespSlverr || st_sub_rsp[r].b.resp == RespDecerr)) +
               int'(st_sub_rsp[r].r_valid && st_sub_req[r].r_ready && (
               st_sub_rsp[r].r.resp == RespSlverr || st_sub_rsp[r].r.resp == RespDecerr)));
    end
    for (int q = 0; q < int'(Pe); q++) begin
      int base;
      bit bulk;
      bit ctl;
      base = 384 + 16 * q;
      bulk = st_pe_valid[q] && !st_pe_side[q].ctl;
      ctl = st_pe_valid[q] && st_pe_side[q].ctl;
      stat_add(base + 0, bulk);
      stat_add(base + 1, bulk && st_pe_side[q].last);
      stat_add(base + 2, ctl && st_pe_data[q][63:58] == OpEvent);
      stat_add(base + 3, bulk && st_pe_side[q].abort);
      stat_add(base + 4, ctl && st_pe_data[q][63:58] == OpGapEvent);
    end
    stat_add(512 + 2 * 8, st_host_take);
    stat_add(512 + 2 * 8 + 1, st_hold[BucketHost]);
    stat_add(512 + 2 * 9, st_order_take);
    stat_add(512 + 2 * 10, st_contain_take);
    for (int p = 0; p < 15; p++) stat_add(640 + p, st_contain_start[p]);
  endfunction

  // a snapshot takes the counts of the cycles before its BVALID rises, a clear restarts them
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < int'(StatWords); w++) begin
        stat_live[w]   = 0;
        shadow[w] = 0;
      end
      snap_armed = 1'b0;
    end else begin
      if (snap_armed && reg_rsp.b_valid) begin
        logic [5:0] groups;
        bit clear;
        groups = snap_data[5:0] & {6{snap_strb[0]}};
        clear = snap_data[8] && snap_strb[1];
        foreach (stat_used[i]) begin
          if (groups[stat_map[stat_used[i]].group]) begin
            shadow[stat_used[i]] = stat_live[stat_used[i]];
            if (clear) stat_live[stat_used[i]] = 0;
          end
        end
        snap_armed = 1'b0;
        snap_b_cycle = cycle;
        if (groups != 0) stat_snapshots++;
      end
      stat_count_cycle();
    end
  end

  // register port master
  int ready_percent;
  bit no_delay;
  int ar_waited;
  int aw_waited;
  longint ar_accept_cycle;
  longint r_valid_cycle;
  longint wr_accept_cycle;
  longint b_valid_cycle;

  task automatic lite_write(logic [31:0] addr, logic [31:0] data, logic [3:0] strb,
                            output logic [1:0] resp);
    int aw_wait;
    int w_wait;
    bit aw_done;
    bit w_done;
    aw_wait = no_delay ? 0 : $urandom_range(0, 3);
    w_wait = no_delay ? 0 : $urandom_range(0, 3);
    aw_waited = 0;
    aw_done = 1'b0;
    w_done = 1'b0;
    resp = 2'bxx;
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        return;
      end
      reg_req.aw_valid = !aw_done && (aw_wait == 0);
      reg_req.aw_addr  = addr;
      reg_req.aw_prot  = 3'b000;
      reg_req.w_valid  = !w_done && (w_wait == 0);
      reg_req.w_data   = data;
      reg_req.w_strb   = strb;
      if (aw_wait != 0) aw_wait--;
      if (w_wait != 0) w_wait--;
      @(posedge clk);
      if (reg_req.aw_valid && reg_rsp.aw_ready) aw_done = 1'b1;
      else if (reg_req.aw_valid) aw_waited++;
      if (reg_req.w_valid && reg_rsp.w_ready) w_done = 1'b1;
      wr_accept_cycle = cycle;
    end
    @(negedge clk);
    reg_req.aw_valid = 1'b0;
    reg_req.w_valid = 1'b0;
    b_valid_cycle = -1;
    forever begin
      if (!rst_n) begin
        aborted = 1'b1;
        reg_req.b_ready = 1'b0;
        return;
      end
      reg_req.b_ready = ($urandom_range(0, 99) < ready_percent);
      @(posedge clk);
      if (reg_rsp.b_valid && b_valid_cycle < 0) b_valid_cycle = cycle;
      if (reg_rsp.b_valid && reg_req.b_ready) begin
        resp = reg_rsp.b_resp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    reg_req.b_ready = 1'b0;
  endtask

  task automatic lite_read(logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int ar_wait;
    bit ar_done;
    ar_wait = no_delay ? 0 : $urandom_range(0, 2);
    ar_waited = 0;
    ar_done = 1'b0;
    data = 'x;
    resp = 2'bxx;
    while (!ar_done) begin
      @(negedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        return;
      end
      reg_req.ar_valid = (ar_wait == 0);
      reg_req.ar_addr  = addr;
      reg_req.ar_prot  = 3'b000;
      if (ar_wait != 0) ar_wait--;
      @(posedge clk);
      if (reg_req.ar_valid && reg_rsp.ar_ready) begin
        ar_done = 1'b1;
        ar_accept_cycle = cycle;
      end else if (reg_req.ar_valid) begin
        ar_waited++;
      end
    end
    read_response(data, resp);
  endtask

  task automatic read_response(output logic [31:0] data, output logic [1:0] resp);
    bit seen;
    seen = 1'b0;
    @(negedge clk);
    reg_req.ar_valid = 1'b0;
    forever begin
      if (!rst_n) begin
        aborted = 1'b1;
        reg_req.r_ready = 1'b0;
        return;
      end
      reg_req.r_ready = ($urandom_range(0, 99) < ready_percent);
      @(posedge clk);
      if (reg_rsp.r_valid && !seen) begin
        seen = 1'b1;
        r_valid_cycle = cycle;
      end
      if (reg_rsp.r_valid && reg_req.r_ready) begin
        data = reg_rsp.r_data;
        resp = reg_rsp.r_resp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    reg_req.r_ready = 1'b0;
  endtask

  task automatic expect_read(logic [31:0] addr, logic [31:0] value, logic [1:0] want, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    longint latency;
    lite_read(addr, data, resp);
    // switch and stream registers answer in the second cycle after the handshake, statistics in
    // the third, and not before the fourth after a snapshot's BVALID
    latency = 2;
    if (addr[31:12] == 20'h2) begin
      latency = 3;
      if (snap_b_cycle + 4 - ar_accept_cycle > latency) latency = snap_b_cycle + 4 - ar_accept_cycle;
    end
    if (r_valid_cycle - ar_accept_cycle != latency) begin
      fail($sformatf(
           "%s: read of %h answered %0d cycles after its address",
           what,
           addr,
           r_valid_cycle - ar_accept_cycle
           ));
    end
    if (resp !== want) begin
      fail($sformatf("%s: read of %h answered %0d, expected %0d", what, addr, resp, want));
    end else if (want == RespOkay && data !== value) begin
      fail($sformatf("%s: read of %h gave %h, expected %h", what, addr, data, value));
    end
  endtask

  task automatic expect_write(logic [31:0] addr, logic [31:0] value, logic [3:0] strb,
                              logic [1:0] want, string what);
    logic [1:0] resp;
    lite_write(addr, value, strb, resp);
    if (b_valid_cycle - wr_accept_cycle != 2) begin
      fail($sformatf(
           "%s: write of %h answered %0d cycles after its data",
           what,
           addr,
           b_valid_cycle - wr_accept_cycle
           ));
    end
    if (resp !== want) begin
      fail($sformatf("%s: write of %h answered %0d, expected %0d", what, addr, resp, want));
    end
  endtask

  // tag tracker model
  bit tag_busy[ModTags];
  int tag_port[ModTags];
  longint tag_age[ModTags];
  int open_percent;
  longint opens;
  longint closes;
  longint timeouts;
  int open_tag;
  int open_port;
  int last_freed;
  bit reuse_tag;
  bit concurrent;
  longint reopened;

  initial begin
    int unsigned local_seed;
    int free[$];
    if (!$value$plusargs("seed=%d", local_seed)) local_seed = 1;
    process::self().srandom(local_seed * 7 + 1);
    mod_ready = 1'b0;
    mod_tag = '0;
    mod_timeout = 1'b0;
    mod_timeout_tag = '0;
    forever begin
      @(negedge clk);
      mod_timeout = 1'b0;
      for (int t = 0; t < int'(ModTags); t++) begin
        if (rst_n && tag_busy[t] && sw_cfg.mod_timeout != 0 && tag_age[t] >= sw_cfg.mod_timeout) begin
          mod_timeout = 1'b1;
          mod_timeout_tag = 2'(t);
          break;
        end
      end
      // as in the tracker, a tag is free again in the cycle of its timeout
      free.delete();
      for (int t = 0; t < int'(ModTags); t++) begin
        if (!tag_busy[t] || (mod_timeout && mod_timeout_tag == 2'(t))) free.push_back(t);
      end
      mod_ready = rst_n && free.size() != 0 && ($urandom_range(0, 99) < open_percent);
      mod_tag   = (free.size() != 0) ? 2'(free[$urandom_range(0, free.size()-1)]) : 2'(0);
      if (mod_timeout && $urandom_range(0, 1) == 0) begin
        mod_tag = mod_timeout_tag;
      end else if (!tag_busy[last_freed] && (reuse_tag || $urandom_range(0, 1) == 0)) begin
        mod_tag = 2'(last_freed);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < int'(ModTags); t++) tag_busy[t] = 1'b0;
    end else begin
      for (int t = 0; t < int'(ModTags); t++) if (tag_busy[t]) tag_age[t]++;
      if (mod_timeout) begin
        tag_busy[mod_timeout_tag] = 1'b0;
        last_freed = mod_timeout_tag;
        timeouts++;
      end
      // the pulse has freed the tag, which may be opened again in this cycle
      if (mod_close && mod_timeout && mod_timeout_tag == mod_close_tag) begin
        fail($sformatf("close of tag %0d in the cycle of its timeout", mod_close_tag));
      end else if (mod_close) begin
        if (!tag_busy[mod_close_tag])
          fail($sformatf("close of tag %0d, which is not open", mod_close_tag));
        if (!concurrent && mod_close_tag != 2'(open_tag)) fail("close of another tag than the access's");
        tag_busy[mod_close_tag] = 1'b0;
        last_freed = mod_close_tag;
        closes++;
      end
      if (mod_open && mod_ready && mod_timeout && mod_tag == mod_timeout_tag) reopened++;
      if (mod_open && mod_ready) begin
        tag_busy[mod_tag] = 1'b1;
        tag_port[mod_tag] = mod_port;
        tag_age[mod_tag] = 0;
        open_tag = mod_tag;
        open_port = mod_port;
        opens++;
      end
    end
  end

  // several accesses outstanding: scripted drivers on every channel, a module model that answers
  // out of order, and the outcome of every access worked out from what the models saw
  typedef struct {
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    int gap;
    longint aw_cycle;
    longint w_cycle;
    longint hs_cycle;
    longint valid_cycle;
    longint done_cycle;
    logic [1:0] resp;
    logic [31:0] rdata;
  } cc_item_t;

  typedef struct {
    longint req_cycle;
    longint rsp_cycle;
    longint timeout_cycle;
    logic [31:0] data;
    bit error;
  } cc_req_t;

  typedef enum int {
    CcNormal,
    CcError,
    CcMute
  } cc_mode_e;

  cc_item_t cc_rd[$];
  cc_item_t cc_wr[$];
  int cc_ready_percent;
  cc_mode_e cc_mode[Acq];
  int cc_delay_min[Acq];
  int cc_delay_max[Acq];
  int cc_index;
  cc_req_t cc_req[int];
  logic [31:0] cc_wdata[int];
  logic [31:0] cc_mem[int];
  crn_ctl_msg_t cc_rsp[$];
  longint cc_rsp_due[$];
  int cc_rsp_key[$];
  int cc_rsp_key_now;
  int cc_tag_key[ModTags];
  bit cc_fenced[Acq][longint];
  crn_err_t cc_err[$];
  longint cc_pop_cycle;
  longint cc_pops;
  int cc_rd_seq_last;
  int cc_wr_seq_last;
  int cc_key_seq[int];
  longint cc_checked;
  logic [5:0] cc_tag_msg[ModTags];
  typedef struct {
    int tag;
    longint id;
    int port;
    longint cycle;
  } cc_open_t;
  cc_open_t cc_opens[$];
  longint cc_open_id[ModTags];
  longint cc_open_count;
  longint cc_both;
  bit cc_unsent_timeout[Acq][longint];
  int cc_tag_port[ModTags];
  longint cc_pulse_after_end;


  // network and module model
  typedef enum int {
    ModNormal,
    ModError,
    ModMute,
    ModLate
  } mod_mode_e;

  mod_mode_e mod_mode;
  int net_ready_percent;
  int stray_percent;
  logic [31:0] mod_mem[int];
  crn_ctl_msg_t rsp_queue[$];
  longint rsp_due[$];
  longint requests;
  longint request_cycle;
  longint response_cycle;
  logic [5:0] live_tag;
  int live_port;
  bit live;
  bit late_held;
  crn_ctl_msg_t late_rsp;

  function automatic logic [31:0] mod_value(int port, int index);
    int key;
    key = port * 1024 + index;
    if (!mod_mem.exists(key)) mod_mem[key] = 32'hc0de_0000 ^ (32'(port) << 20) ^ 32'(index * 977);
    return mod_mem[key];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_queue.delete();
      rsp_due.delete();
      live = 1'b0;
      late_held = 1'b0;
    end else begin
      if (host_rsp_valid && live && host_rsp_msg.tag == live_tag) begin
        response_cycle = cycle;
      end
      if (!concurrent && host_req_valid && host_req_ready) begin
        crn_ctl_msg_t m;
        crn_ctl_msg_t r;
        int index;
        int port;
        m = host_req_msg;
        requests++;
        request_cycle = cycle;
        port = int'(m.dst);
        index = int'(m.payload[41:32]);
        if (m.src != NodeBits'(NodeHost)) fail("request source is not the host");
        if (m.dst >= NodeBits'(Acq)) fail("request to a node that is no module");
        if (!tag_busy[m.tag[1:0]] || tag_port[m.tag[1:0]] != port) begin
          fail("request carries a tag that is not open for its module");
        end
        if (m.payload[43:42] != 2'b00) fail("request payload bits 43:42 set");
        r = '0;
        r.src = m.dst;
        r.dst = NodeBits'(NodeHost);
        r.tag = m.tag;
        if (m.opcode == OpRegWrite) begin
          r.opcode = OpRegWriteResp;
          if (mod_mode == ModNormal || mod_mode == ModLate)
            mod_mem[port*1024+index] = m.payload[31:0];
        end else if (m.opcode == OpRegRead) begin
          r.opcode = OpRegReadResp;
          if (m.payload[31:0] != 0) fail("read request with data");
          r.payload[31:0] = mod_value(port, index);
        end else begin
          fail("request opcode is neither read nor write");
        end
        r.payload[PayloadErrorBit] = (mod_mode == ModError);
        live_tag = m.tag;
        live_port = port;
        live = 1'b1;
        if (late_held) begin
          // the late answer of a timed-out access arrives while this one waits
          rsp_queue.push_back(late_rsp);
          rsp_due.push_back(cycle + 1);
          late_held = 1'b0;
        end
        if (mod_mode == ModLate) begin
          late_rsp  = r;
          late_held = 1'b1;
        end else if (mod_mode != ModMute) begin
          rsp_queue.push_back(r);
          rsp_due.push_back(cycle + $urandom_range(2, 12));
        end
      end
    end
  end

  initial begin
    int unsigned local_seed;
    if (!$value$plusargs("seed=%d", local_seed)) local_seed = 1;
    process::self().srandom(local_seed * 7 + 2);
    host_req_ready = 1'b0;
    host_rsp_valid = 1'b0;
    host_rsp_msg   = '0;
    forever begin
      @(negedge clk);
      host_req_ready = rst_n && ($urandom_range(0, 99) < net_ready_percent);
      host_rsp_valid = 1'b0;
      cc_rsp_key_now = -1;
      if (!rst_n) continue;
      if (concurrent) begin
        int due;
        // any answer that is due, so that answers overtake each other
        due = -1;
        foreach (cc_rsp_due[i]) begin
          if (cc_rsp_due[i] <= cycle && (due < 0 || $urandom_range(0, 1) == 0)) due = i;
        end
        if (due >= 0) begin
          host_rsp_valid = 1'b1;
          host_rsp_msg = cc_rsp[due];
          cc_rsp_key_now = cc_rsp_key[due];
          cc_rsp.delete(due);
          cc_rsp_due.delete(due);
          cc_rsp_key.delete(due);
        end else if ($urandom_range(0, 99) < stray_percent) begin
          // a response that matches no outstanding access: another serial number
          host_rsp_valid = 1'b1;
          host_rsp_msg = '0;
          host_rsp_msg.opcode = ($urandom_range(0, 1) == 0) ? OpRegReadResp : OpRegWriteResp;
          host_rsp_msg.src = NodeBits'($urandom_range(0, Acq - 1));
          host_rsp_msg.dst = NodeBits'(NodeHost);
          host_rsp_msg.payload = {$urandom, $urandom};
          host_rsp_msg.tag = 6'($urandom_range(0, ModTags - 1));
          if (tag_busy[host_rsp_msg.tag[1:0]] && cc_tag_key[host_rsp_msg.tag[1:0]] >= 0) begin
            host_rsp_msg.tag = cc_tag_msg[host_rsp_msg.tag[1:0]] ^ 6'b10_0000;
            if ($urandom_range(0, 1) == 0) begin
              host_rsp_msg.src = NodeBits'(tag_port[host_rsp_msg.tag[1:0]]);
            end
          end
        end
        continue;
      end
      if (rsp_queue.size() != 0 && rsp_due[0] <= cycle) begin
        host_rsp_valid = 1'b1;
        host_rsp_msg   = rsp_queue.pop_front();
        void'(rsp_due.pop_front());
      end else if ($urandom_range(0, 99) < stray_percent) begin
        // a response that belongs to no open access
        host_rsp_valid = 1'b1;
        host_rsp_msg = '0;
        host_rsp_msg.opcode = OpRegReadResp;
        host_rsp_msg.src = NodeBits'($urandom_range(0, Acq - 1));
        host_rsp_msg.dst = NodeBits'(NodeHost);
        host_rsp_msg.payload = {$urandom, $urandom};
        host_rsp_msg.payload[PayloadErrorBit] = 1'b0;
        if (live && $urandom_range(0, 1) == 0) begin
          // the waiting access's tag from another module
          host_rsp_msg.tag = live_tag;
          host_rsp_msg.src = NodeBits'((live_port + $urandom_range(1, Acq - 1)) % Acq);
        end else begin
          do begin
            host_rsp_msg.tag = 6'($urandom);
          end while (live && host_rsp_msg.tag == live_tag);
        end
      end
    end
  end

  // host event source
  bit event_enable;
  bit event_held;
  crn_ctl_msg_t event_expect[$];
  longint event_pushes;

  initial begin
    int unsigned local_seed;
    if (!$value$plusargs("seed=%d", local_seed)) local_seed = 1;
    process::self().srandom(local_seed * 7 + 3);
    host_event_valid = 1'b0;
    host_event_msg   = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        event_held = 1'b0;
      end else if (!event_held && event_enable && $urandom_range(0, 3) == 0) begin
        host_event_msg = {$urandom, $urandom};
        event_held = 1'b1;
      end
      host_event_valid = event_held;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      event_expect.delete();
    end else if (host_event_valid && host_event_ready) begin
      event_expect.push_back(host_event_msg);
      event_held = 1'b0;
      event_pushes++;
    end
  end

  // error log model
  bit errlog_enable;
  int errlog_percent;
  logic [63:0] errlog_q[$];
  longint errlog_pushes;

  initial begin
    int unsigned local_seed;
    if (!$value$plusargs("seed=%d", local_seed)) local_seed = 1;
    process::self().srandom(local_seed * 7 + 4);
    err_irq = 1'b0;
    forever begin
      @(negedge clk);
      err_irq = 1'b0;
      if (rst_n && errlog_enable && errlog_q.size() < int'(ErrlogDepth) && $urandom_range(
              0, 99
          ) < errlog_percent) begin
        errlog_q.push_back(
            {32'(cycle), 4'($urandom_range(1, 8)), 4'($urandom_range(0, 14)), 24'($urandom)});
        err_irq = 1'b1;
        errlog_pushes++;
      end
      errlog_valid = (errlog_q.size() != 0);
      errlog = errlog_valid ? errlog_q[0] : 64'h0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      errlog_q.delete();
    end else if (errlog_pop) begin
      if (errlog_q.size() == 0) fail("error log popped while empty");
      else void'(errlog_q.pop_front());
    end
  end

  // pulses from the block
  int commit_seen[$];
  crn_circ_entry_t commit_entry_seen[$];
  logic [2:0] control_seen[Acq];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < Acq; s++) begin
        if (commit[s]) begin
          commit_seen.push_back(s);
          commit_entry_seen.push_back(commit_entry[s]);
        end
        control_seen[s] |= {flush[s], stop[s], arm[s]};
      end
    end
    if (!rst_n && (reg_rsp.aw_ready || reg_rsp.w_ready || reg_rsp.ar_ready || reg_rsp.b_valid ||
                   reg_rsp.r_valid || host_req_valid || mod_open || irq != '0)) begin
      fail("ready or valid output during reset");
    end
  end

  // register barrier slots of the streams: two each, given back one or two cycles after the
  // pulse unless the test holds them
  localparam int RegisterSlots = 2;
  int slots_free[Acq];
  longint slot_due[Acq][$];
  bit hold_returns = 1'b0;
  int slots_refused = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Acq; s++) begin
        slots_free[s] = RegisterSlots;
        slot_due[s].delete();
      end
    end else begin
      for (int s = 0; s < Acq; s++) begin
        int need;
        need = int'(stop[s]) + int'(flush[s]);
        if (need > 0 && need > slots_free[s]) begin
          fail($sformatf("stream %0d: %0d barrier pulses with %0d slots free", s, need,
                         slots_free[s]));
        end
        slots_free[s] -= need;
        repeat (need) slot_due[s].push_back(cycle + longint'($urandom_range(1, 2)));
      end
    end
  end

  always @(negedge clk) begin
    for (int s = 0; s < Acq; s++) begin
      int back;
      back = 0;
      while (rst_n && !hold_returns && slot_due[s].size() > 0 && slot_due[s][0] <= cycle) begin
        void'(slot_due[s].pop_front());
        back++;
      end
      slots_free[s] += back;
      reg_return[s] = 2'(back);
    end
  end

  // helpers
  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] stream_addr(int s, logic [31:0] offset);
    return StreamBase + StreamStride * s + offset;
  endfunction

  function automatic logic [31:0] window_addr(int p, int index);
    return WindowBase + WindowStride * p + 4 * index;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drive_inputs_idle();
    commit_busy = '0;
    commit_done = '0;
    for (int s = 0; s < Acq; s++) begin
      commit_reject[s] = RejNone;
      state[s] = StIdle;
    end
    trig_rec = '0;
    entry_in_force = '0;
    entry_pending = '0;
    entry_apply = '0;
    rings_expected = '0;
    accepted_seq = '0;
    stat_discard = '0;
    stop_done = '0;
    flush_done = '0;
    done_error = '0;
  endtask

  task automatic check_reset_values(string when);
    foreach (switch_regs[i]) begin
      expect_read(switch_regs[i].offset, switch_regs[i].reset, RespOkay, {
                  when, " ", switch_regs[i].name});
    end
    for (int s = 0; s < Acq; s++) begin
      foreach (stream_regs[i]) begin
        expect_read(stream_addr(s, stream_regs[i].offset), stream_regs[i].reset, RespOkay,
                    $sformatf("%s stream %0d %s", when, s, stream_regs[i].name));
      end
    end
    foreach (stat_used[i]) begin
      expect_read(StatsBase + 32'(4 * stat_used[i]), 32'h0, RespOkay, {
                  when, " ", stat_map[stat_used[i]].name});
    end
    if (sw_cfg.weight[0] != 8'd4 || sw_cfg.weight[1] != 8'd2 || sw_cfg.weight[2] != 8'd1 ||
        sw_cfg.quota[0] != 10'd256 || sw_cfg.quota[1] != 10'd128 || sw_cfg.quota[2] != 10'd128 ||
        sw_cfg.mem_timeout != 20'h4000 || sw_cfg.mod_timeout != 20'h1000 ||
        sw_cfg.bucket_interval != {BucketSources{8'd20}} ||
        sw_cfg.bucket_depth != {BucketSources{4'd4}} || sw_cfg.quantum != 8'd16 ||
        sw_cfg.contain_reset_cycles != 16'd64 || port_enable != 15'h7fff ||
        sw_cfg.mem_top_pages != 29'h1000_0000) begin
      fail({when, ": switch settings output not at reset values"});
    end
  endtask

  // an access in the first cycle after reset. Reset is released just after a rising edge,
  // and the port raises its readies at the next one.
  task automatic reset_release_with_access(bit write);
    logic [31:0] data;
    logic [ 1:0] resp;
    @(posedge clk);
    #1 rst_n = 1'b1;
    aborted  = 1'b0;
    no_delay = 1'b1;
    if (write) begin
      lite_write(32'h044, 32'h5, 4'hf, resp);
      if (resp !== RespOkay) fail("write in the first cycle after reset refused");
      if (aw_waited > 1) fail("first write after reset not taken at the second edge");
      no_delay = 1'b0;
      expect_read(32'h044, 32'h5, RespOkay, "IRQ_ENABLE written first after reset");
      expect_write(32'h044, 32'h0, 4'hf, RespOkay, "IRQ_ENABLE");
    end else begin
      lite_read(32'h000, data, resp);
      if (resp !== RespOkay || data !== 32'h4352_4e53) fail("read in the first cycle after reset");
      if (ar_waited > 1) fail("first read after reset not taken at the second edge");
    end
    no_delay = 1'b0;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n   = 1'b0;
    reg_req = '0;
    drive_inputs_idle();
    for (int s = 0; s < Acq; s++) control_seen[s] = '0;
    commit_seen.delete();
    commit_entry_seen.delete();
    repeat (cycles) @(negedge clk);
  endtask

  // test sections
  task automatic test_access_types();
    logic [31:0] value;
    logic [31:0] expect_value;
    logic [ 3:0] strb;
    // switch settings: every RW register with full and partial strobes
    foreach (switch_regs[i]) begin
      if (switch_regs[i].access == Rw) begin
        value = $urandom;
        expect_write(switch_regs[i].offset, value, 4'hf, RespOkay, switch_regs[i].name);
        expect_value = value & switch_regs[i].mask;
        expect_read(switch_regs[i].offset, expect_value, RespOkay, switch_regs[i].name);
        strb  = 4'($urandom_range(1, 14));
        value = $urandom;
        expect_write(switch_regs[i].offset, value, strb, RespOkay, switch_regs[i].name);
        expect_value = ((expect_value & ~strobe_mask(strb)) | (value & strobe_mask(strb))) &
            switch_regs[i].mask;
        expect_read(switch_regs[i].offset, expect_value, RespOkay, {switch_regs[i].name, " strobed"
                    });
        expect_write(switch_regs[i].offset, switch_regs[i].reset, 4'hf, RespOkay,
                     switch_regs[i].name);
      end else if (switch_regs[i].access == Ro) begin
        expect_write(switch_regs[i].offset, $urandom, 4'hf, RespOkay, switch_regs[i].name);
      end
    end
    // RO writes were ignored
    foreach (switch_regs[i]) begin
      if (switch_regs[i].access == Ro) begin
        expect_read(switch_regs[i].offset, switch_regs[i].reset, RespOkay, {
                    switch_regs[i].name, " after write"});
      end
    end
    // the switch settings reach their output
    expect_write(32'h018, 32'h00_07_03_05, 4'hf, RespOkay, "WEIGHTS");
    expect_write(32'h01c, {2'b0, 10'd100, 10'd200, 10'd300}, 4'hf, RespOkay, "QUOTA");
    expect_write(32'h020, 32'h1234, 4'hf, RespOkay, "MEM_TIMEOUT");
    expect_write(32'h028, 32'h0709, 4'hf, RespOkay, "BUCKET");
    expect_write(32'h010, 32'h0abc_def0, 4'hf, RespOkay, "MEM_TOP");
    expect_write(32'h02c, 32'h0000_0021, 4'hf, RespOkay, "QUANTUM");
    expect_write(32'h030, 32'h0000_1234, 4'hf, RespOkay, "CONTAIN_RESET");
    expect_write(32'h034, 32'h0000_5a5a, 4'hf, RespOkay, "PORT_ENABLE");
    for (int a = 0; a < 8; a++) begin
      expect_write(32'h080 + 32'(4 * a), 32'(12'h100 * (a % 15 + 1) + 12'(a + 3)), 4'hf, RespOkay,
                   "BUCKET_ACQ");
    end
    idle(2);
    if (sw_cfg.weight[0] != 8'd5 || sw_cfg.weight[1] != 8'd3 || sw_cfg.weight[2] != 8'd7 ||
        sw_cfg.quota[0] != 10'd300 || sw_cfg.quota[1] != 10'd200 || sw_cfg.quota[2] != 10'd100 ||
        sw_cfg.mem_timeout != 20'h1234 || sw_cfg.bucket_interval[BucketHost] != 8'd9 ||
        sw_cfg.bucket_depth[BucketHost] != 4'd7 || sw_cfg.mem_top_pages != 29'h0abc_def0 ||
        sw_cfg.quantum != 8'h21 || sw_cfg.contain_reset_cycles != 16'h1234 ||
        port_enable != 15'h5a5a) begin
      fail("switch settings output does not follow the registers");
    end
    for (int a = 0; a < 8; a++) begin
      if (sw_cfg.bucket_interval[a] != 8'(a + 3) || sw_cfg.bucket_depth[a] != 4'(a % 15 + 1))
        fail($sformatf("module %0d bucket settings do not follow BUCKET_ACQ%0d", a, a));
    end
    // stream registers
    for (int s = 0; s < Acq; s++) begin
      foreach (stream_regs[i]) begin
        if (stream_regs[i].access == Rw) begin
          value = $urandom;
          strb  = ($urandom_range(0, 1) == 0) ? 4'hf : 4'($urandom_range(1, 14));
          expect_write(stream_addr(s, stream_regs[i].offset), value, strb, RespOkay,
                       stream_regs[i].name);
          expect_read(stream_addr(s, stream_regs[i].offset), value & strobe_mask(strb
                      ) & stream_regs[i].mask, RespOkay, $sformatf(
                      "stream %0d %s", s, stream_regs[i].name));
          expect_write(stream_addr(s, stream_regs[i].offset), 32'h0, 4'hf, RespOkay,
                       stream_regs[i].name);
        end else if (stream_regs[i].access == Ro) begin
          expect_write(stream_addr(s, stream_regs[i].offset), $urandom, 4'hf, RespOkay,
                       stream_regs[i].name);
          expect_read(stream_addr(s, stream_regs[i].offset), 32'h0, RespOkay, $sformatf(
                      "stream %0d %s after write", s, stream_regs[i].name));
        end else begin
          expect_read(stream_addr(s, stream_regs[i].offset), 32'h0, RespOkay, $sformatf(
                      "stream %0d %s", s, stream_regs[i].name));
        end
      end
    end
  endtask

  task automatic test_unmapped();
    logic [31:0] holes[$];
    holes = '{
        32'h00c,
        32'h014,
        32'h038,
        32'h03c,
        32'h048,
        32'h05c,
        32'h06c,
        32'h074,
        32'h07c,
        32'h0a0,
        32'hffc,
        stream_addr(0, 32'h54),
        stream_addr(Acq - 1, 32'he0),
        stream_addr(0, 32'hf0),
        stream_addr(Acq - 1, 32'hfc),
        StreamBase + StreamStride * Acq,
        32'h3000,
        32'hf000,
        WindowBase + WindowStride * Acq,
        32'h2_0000,
        32'h8000_0000
    };
    for (int w = 0; w < int'(StatWords); w += 1 + $urandom_range(0, 40)) begin
      if (!stat_map[w].used) holes.push_back(StatsBase + 32'(4 * w));
    end
    holes.push_back(StatsBase + 32'(4 * 12));
    holes.push_back(StatsBase + 32'(4 * (128 + 11)));
    holes.push_back(StatsBase + 32'(4 * (256 + 6)));
    holes.push_back(StatsBase + 32'(4 * (384 + 5)));
    holes.push_back(StatsBase + 32'(4 * (512 + 22)));
    holes.push_back(StatsBase + 32'(4 * (640 + 15)));
    holes.push_back(StatsBase + 32'hffc);
    foreach (holes[i]) begin
      expect_read(holes[i], 32'h0, RespSlverr, "unmapped");
      expect_write(holes[i], $urandom, 4'hf, RespSlverr, "unmapped");
    end
  endtask

  // entry of a commit, from the register values as the register map defines them
  function automatic crn_circ_entry_t expected_entry(
      logic [31:0] cfg_word, logic [63:0] base, logic [63:0] size, logic [31:0] post,
      logic [3:0] mask, logic [3:0][63:0] pair_base, logic [3:0][63:0] pair_size);
    crn_circ_entry_t entry;
    entry = '0;
    entry.enable = cfg_word[0];
    entry.ring_set = cfg_word[5];
    entry.pe_enable = cfg_word[3];
    entry.pe_port = cfg_word[4];
    entry.slots = cfg_word[12:8];
    entry.post_count = post;
    if (cfg_word[5]) begin
      entry.ring_mask = mask;
      for (int m = 0; m < 4; m++) begin
        if (mask[m]) begin
          entry.ring_base[m] = pair_base[m][37:0];
          entry.ring_size[m] = pair_size[m][37:0];
        end
      end
    end else begin
      entry.ring_mask[cfg_word[2:1]] = 1'b1;
      entry.ring_base[cfg_word[2:1]] = base[37:0];
      entry.ring_size[cfg_word[2:1]] = size[37:0];
    end
    return entry;
  endfunction

  task automatic test_streams();
    logic [31:0] cfg_word;
    logic [63:0] base;
    logic [63:0] size;
    logic [31:0] post;
    logic [3:0] mask;
    logic [3:0][63:0] pair_base;
    logic [3:0][63:0] pair_size;
    crn_circ_entry_t got;
    crn_circ_entry_t want;
    int s;
    for (int n = 0; n < 4 * int'(Acq); n++) begin
      s = (n < int'(Acq)) ? n : $urandom_range(0, Acq - 1);
      cfg_word = $urandom;
      // every stream is committed once in each mode, the rest at random
      if (n < 2 * int'(Acq)) cfg_word[5] = (n >= int'(Acq));
      base = {$urandom, $urandom};
      size = {$urandom, $urandom};
      post = $urandom;
      mask = 4'($urandom);
      for (int m = 0; m < 4; m++) begin
        pair_base[m] = {$urandom, $urandom};
        pair_size[m] = {$urandom, $urandom};
        expect_write(stream_addr(s, 32'h60 + 32'(16 * m)), pair_base[m][31:0], 4'hf, RespOkay,
                     "RING_BASE_LO of a port");
        expect_write(stream_addr(s, 32'h64 + 32'(16 * m)), pair_base[m][63:32], 4'hf, RespOkay,
                     "RING_BASE_HI of a port");
        expect_write(stream_addr(s, 32'h68 + 32'(16 * m)), pair_size[m][31:0], 4'hf, RespOkay,
                     "RING_SIZE_LO of a port");
        expect_write(stream_addr(s, 32'h6c + 32'(16 * m)), pair_size[m][63:32], 4'hf, RespOkay,
                     "RING_SIZE_HI of a port");
      end
      expect_write(stream_addr(s, 32'h58), {$urandom_range(0, 15) << 4, mask}, 4'hf, RespOkay,
                   "RING_MASK");
      expect_write(stream_addr(s, 32'h00), cfg_word, 4'hf, RespOkay, "CFG");
      expect_write(stream_addr(s, 32'h04), base[31:0], 4'hf, RespOkay, "RING_BASE_LO");
      expect_write(stream_addr(s, 32'h08), base[63:32], 4'hf, RespOkay, "RING_BASE_HI");
      expect_write(stream_addr(s, 32'h0c), size[31:0], 4'hf, RespOkay, "RING_SIZE_LO");
      expect_write(stream_addr(s, 32'h10), size[63:32], 4'hf, RespOkay, "RING_SIZE_HI");
      expect_write(stream_addr(s, 32'h14), post, 4'hf, RespOkay, "POST_COUNT");
      if (commit_seen.size() != 0) fail("commit without a write to COMMIT");
      expect_write(stream_addr(s, 32'h18), 32'h1, 4'hf, RespOkay, "COMMIT");
      idle(2);
      if (commit_seen.size() != 1 || commit_seen[0] != s) begin
        fail($sformatf("stream %0d: commit pulse missing or on another stream", s));
      end else begin
        got  = commit_entry_seen[0];
        want = expected_entry(cfg_word, base, size, post, mask, pair_base, pair_size);
        if (got != want) begin
          fail($sformatf("stream %0d: committed entry %h, expected %h", s, got, want));
        end
      end
      commit_seen.delete();
      commit_entry_seen.delete();
      // a write of 0 commits nothing
      expect_write(stream_addr(s, 32'h18), 32'h0, 4'hf, RespOkay, "COMMIT");
      idle(2);
      if (commit_seen.size() != 0) fail("COMMIT written with 0 committed");
    end

    // commit outcome
    for (int n = 0; n < 6; n++) begin
      crn_reject_e reason;
      s = $urandom_range(0, Acq - 1);
      reason = crn_reject_e'($urandom_range(0, 8));
      @(negedge clk);
      commit_busy[s] = 1'b1;
      expect_read(stream_addr(s, 32'h1c), 32'h1 | (reason_bits(s) << 2) | (rejected_bit(s) << 1),
                  RespOkay, "COMMIT_STATUS pending");
      @(negedge clk);
      commit_busy[s]   = 1'b0;
      commit_done[s]   = 1'b1;
      commit_reject[s] = reason;
      @(negedge clk);
      commit_done[s]   = 1'b0;
      commit_reject[s] = RejNone;
      last_reason[s]   = reason;
      expect_read(stream_addr(s, 32'h1c), {26'b0, 4'(reason), reason != RejNone, 1'b0}, RespOkay,
                  "COMMIT_STATUS done");
    end

    // controls
    for (int n = 0; n < 3 * int'(Acq); n++) begin
      logic [2:0] bits;
      s = $urandom_range(0, Acq - 1);
      bits = 3'($urandom_range(1, 7));
      for (int t = 0; t < Acq; t++) control_seen[t] = '0;
      expect_write(stream_addr(s, 32'h20), {29'b0, bits}, 4'hf, RespOkay, "CONTROL");
      idle(2);
      for (int t = 0; t < Acq; t++) begin
        if (control_seen[t] != ((t == s) ? bits : 3'b000)) begin
          fail($sformatf("CONTROL of stream %0d: pulses %b on stream %0d", s, control_seen[t], t));
        end
      end
    end

    // status and counters
    for (int n = 0; n < 12; n++) begin
      for (int t = 0; t < Acq; t++) begin
        state[t] = crn_stream_state_e'($urandom_range(0, 4));
        trig_rec[t] = random_record(n);
        // a pending change shows the next entry, and the rings in force are those seen last
        // with nothing pending or in a hand-over
        entry_in_force[t] = '0;
        entry_in_force[t].enable = 1'($urandom_range(0, 1));
        entry_in_force[t].ring_mask = 4'($urandom);
        entry_pending[t] = (n > 0) && ($urandom_range(0, 1) == 1);
        // a hand-over shows the entry taken, also when the next entry pends at once
        entry_apply[t] = entry_pending[t] && ($urandom_range(0, 3) == 0);
        if (!entry_pending[t] || entry_apply[t]) begin
          rings_expected[t] = entry_in_force[t].enable ? entry_in_force[t].ring_mask : 4'b0;
        end
        accepted_seq[t] = {$urandom, $urandom};
        stat_discard[t] = $urandom;
      end
      s = $urandom_range(0, Acq - 1);
      expect_read(stream_addr(s, 32'h24), {27'b0, trig_rec[s].marked, trig_rec[s].done, 3'(state[s])
                  }, RespOkay, "STATUS");
      expect_read(stream_addr(s, 32'h28), trig_rec[s].timestamp[31:0], RespOkay, "TRIG_TS_LO");
      expect_read(stream_addr(s, 32'h2c), trig_rec[s].timestamp[63:32], RespOkay, "TRIG_TS_HI");
      expect_read(stream_addr(s, 32'h30), first_addr(trig_rec[s].trig_rings, trig_rec[s].trig_addr
                  ) & 32'hffff_ffff, RespOkay, "TRIG_ADDR_LO");
      expect_read(stream_addr(s, 32'h34), 32'(first_addr(trig_rec[s].trig_rings, trig_rec[s].trig_addr
                  ) >> 32), RespOkay, "TRIG_ADDR_HI");
      expect_read(stream_addr(s, 32'h38), first_addr(trig_rec[s].last_rings, trig_rec[s].last_addr
                  ) & 32'hffff_ffff, RespOkay, "LAST_ADDR_LO");
      expect_read(stream_addr(s, 32'h3c), 32'(first_addr(trig_rec[s].last_rings, trig_rec[s].last_addr
                  ) >> 32), RespOkay, "LAST_ADDR_HI");
      expect_read(stream_addr(s, 32'h5c), {16'b0, trig_rec[s].last_rings, trig_rec[s].trig_rings,
                                           trig_rec[s].lost, rings_expected[s]}, RespOkay,
                  "RING_STATUS");
      for (int m = 0; m < int'(Mem); m++) begin
        expect_read(stream_addr(s, 32'ha0 + 32'(16 * m)), trig_rec[s].trig_addr[m][31:0], RespOkay,
                    "RING_TRIG_LO");
        expect_read(stream_addr(s, 32'ha4 + 32'(16 * m)), 32'(trig_rec[s].trig_addr[m][37:32]),
                    RespOkay, "RING_TRIG_HI");
        expect_read(stream_addr(s, 32'ha8 + 32'(16 * m)), trig_rec[s].last_addr[m][31:0], RespOkay,
                    "RING_LAST_LO");
        expect_read(stream_addr(s, 32'hac + 32'(16 * m)), 32'(trig_rec[s].last_addr[m][37:32]),
                    RespOkay, "RING_LAST_HI");
      end
      expect_read(stream_addr(s, 32'h40), trig_rec[s].gap_count, RespOkay, "GAP_COUNT");
      expect_read(stream_addr(s, 32'h44), trig_rec[s].drop_count, RespOkay, "DROP_COUNT");
      expect_read(stream_addr(s, 32'h48), accepted_seq[s][31:0], RespOkay, "ACCEPTED_LO");
      expect_read(stream_addr(s, 32'h4c), accepted_seq[s][63:32], RespOkay, "ACCEPTED_HI");
      expect_read(stream_addr(s, 32'h50), stat_discard[s], RespOkay, "DISCARD_COUNT");
    end
    drive_inputs_idle();
  endtask


  // a record with random fields; the first passes have one ring or none in each mask, so that
  // the single-ring reading of TRIG_ADDR and LAST_ADDR is seen as well as the lowest of several
  function automatic crn_trig_rec_t random_record(int pass);
    crn_trig_rec_t rec;
    rec.done = 1'($urandom_range(0, 1));
    rec.marked = 1'($urandom_range(0, 1));
    rec.timestamp = {$urandom, $urandom};
    rec.lost = 4'($urandom);
    if (pass == 0) begin
      rec.trig_rings = 4'(1 << $urandom_range(0, 3));
      rec.last_rings = 4'(1 << $urandom_range(0, 3));
    end else if (pass == 1) begin
      rec.trig_rings = '0;
      rec.last_rings = '0;
    end else begin
      rec.trig_rings = 4'($urandom);
      rec.last_rings = 4'($urandom);
    end
    for (int m = 0; m < 4; m++) begin
      rec.trig_addr[m] = 38'({$urandom, $urandom});
      rec.last_addr[m] = 38'({$urandom, $urandom});
    end
    rec.gap_count = $urandom;
    rec.drop_count = $urandom;
    return rec;
  endfunction

  function automatic logic [63:0] first_addr(logic [3:0] rings, logic [3:0][37:0] addr);
    for (int m = 0; m < 4; m++) begin
      if (rings[m]) return 64'(addr[m]);
    end
    return '0;
  endfunction

  function automatic logic [31:0] reason_bits(int s);
    return 32'(last_reason[s]);
  endfunction

  function automatic logic [31:0] rejected_bit(int s);
    return 32'(last_reason[s] != RejNone);
  endfunction

  // Two flushes take the stream's register slots and the stream gives none back. A third flush,
  // and a stop with an arm, must be refused with no pulse, and a flush must go through once a slot
  // is given back.
  task automatic test_control_refused();
    int s;
    s = $urandom_range(0, Acq - 1);
    idle(4);
    hold_returns = 1'b1;
    for (int t = 0; t < Acq; t++) control_seen[t] = '0;
    expect_write(stream_addr(s, 32'h20), 32'h4, 4'hf, RespOkay, "CONTROL flush 1");
    expect_write(stream_addr(s, 32'h20), 32'h4, 4'hf, RespOkay, "CONTROL flush 2");
    idle(2);
    control_seen[s] = '0;
    expect_write(stream_addr(s, 32'h20), 32'h4, 4'hf, RespSlverr, "CONTROL flush without a slot");
    expect_write(stream_addr(s, 32'h20), 32'h3, 4'hf, RespSlverr, "CONTROL stop without a slot");
    idle(40);
    if (control_seen[s] != 3'b000) fail("control pulse sent while the stream has no register slot");
    expect_write(stream_addr(s, 32'h20), 32'h1, 4'hf, RespOkay, "CONTROL arm alone");
    hold_returns = 1'b0;
    idle(4);
    control_seen[s] = '0;
    expect_write(stream_addr(s, 32'h20), 32'h4, 4'hf, RespOkay, "CONTROL flush after a slot");
    idle(2);
    if (control_seen[s] != 3'b100) fail("flush gave no pulse after a slot was given back");
    slots_refused++;
  endtask

  task automatic test_stream_done();
    logic [31:0] expect_done;
    expect_done = '0;
    for (int n = 0; n < 10; n++) begin
      int s;
      s = $urandom_range(0, Acq - 1);
      @(negedge clk);
      case ($urandom_range(
          0, 3
      ))
        0: begin
          stop_done[s]   = 1'b1;
          expect_done[s] = 1'b1;
        end
        1: begin
          flush_done[s] = 1'b1;
          expect_done[8+s] = 1'b1;
        end
        2: begin
          stop_done[s] = 1'b1;
          done_error[s] = 1'b1;
          expect_done[s] = 1'b1;
          expect_done[16+s] = 1'b1;
        end
        default: begin
          flush_done[s] = 1'b1;
          done_error[s] = 1'b1;
          expect_done[8+s] = 1'b1;
          expect_done[16+s] = 1'b1;
        end
      endcase
      @(negedge clk);
      stop_done  = '0;
      flush_done = '0;
      done_error = '0;
      expect_read(32'h070, expect_done, RespOkay, "STREAM_DONE");
      expect_read(32'h040, {30'b0, expect_done != 0, 1'b0}, RespOkay, "IRQ_STATUS stream bit");
      if ($urandom_range(0, 2) == 0) begin
        logic [31:0] clear;
        clear = $urandom & expect_done;
        expect_write(32'h070, clear, 4'hf, RespOkay, "STREAM_DONE clear");
        expect_done &= ~clear;
      end
    end
    expect_write(32'h044, 32'h2, 4'hf, RespOkay, "IRQ_ENABLE");
    idle(2);
    if (irq != {1'b0, expect_done != 0, 1'b0}) fail("irq_o[1] does not follow STREAM_DONE");
    expect_write(32'h070, 32'hffff_ffff, 4'hf, RespOkay, "STREAM_DONE clear all");
    expect_read(32'h070, 32'h0, RespOkay, "STREAM_DONE cleared");
    idle(2);
    if (irq != 3'b000) fail("irq_o[1] stays after STREAM_DONE cleared");
    expect_write(32'h044, 32'h0, 4'hf, RespOkay, "IRQ_ENABLE");
  endtask

  task automatic test_events();
    logic [31:0] lo;
    logic [31:0] hi;
    logic [1:0] resp;
    int count;
    // fill the queue until it pushes back
    event_enable = 1'b1;
    idle(8 * EventDepth);
    event_enable = 1'b0;
    idle(2);
    if (event_expect.size() != int'(EventDepth)) begin
      fail($sformatf("event queue took %0d events, expected %0d", event_expect.size(), EventDepth));
    end
    if (host_event_ready) fail("event queue ready while full");
    expect_read(32'h060, EventDepth, RespOkay, "EVENT_COUNT full");
    expect_read(32'h040, 32'h4, RespOkay, "IRQ_STATUS event bit");
    expect_write(32'h044, 32'h4, 4'hf, RespOkay, "IRQ_ENABLE");
    idle(2);
    if (irq != 3'b100) fail("irq_o[2] not raised for a waiting event");
    count = event_expect.size();
    event_enable = 1'b1;
    while (count != 0) begin
      lite_read(32'h064, lo, resp);
      if (resp !== RespOkay || lo !== event_expect[0][31:0]) fail("EVENT_LO wrong");
      lite_read(32'h064, lo, resp);
      if (resp !== RespOkay || lo !== event_expect[0][31:0]) fail("EVENT_LO read popped");
      lite_read(32'h068, hi, resp);
      if (resp !== RespOkay || hi !== event_expect[0][63:32]) fail("EVENT_HI wrong");
      void'(event_expect.pop_front());
      if ($urandom_range(0, 3) == 0) event_enable = 1'b0;
      count = event_expect.size();
    end
    event_enable = 1'b0;
    idle(4);
    while (event_expect.size() != 0) begin
      expect_read(32'h060, event_expect.size(), RespOkay, "EVENT_COUNT");
      expect_read(32'h068, event_expect[0][63:32], RespOkay, "EVENT_HI");
      void'(event_expect.pop_front());
    end
    expect_read(32'h060, 32'h0, RespOkay, "EVENT_COUNT empty");
    expect_read(32'h068, 32'h0, RespOkay, "EVENT_HI empty");
    expect_read(32'h040, 32'h0, RespOkay, "IRQ_STATUS without events");
    idle(2);
    if (irq != 3'b000) fail("irq_o[2] stays with no event");
    expect_write(32'h044, 32'h0, 4'hf, RespOkay, "IRQ_ENABLE");
  endtask

  task automatic test_errlog();
    logic [31:0] head_time;
    logic [31:0] data;
    logic [ 1:0] resp;
    errlog_enable = 1'b1;
    idle(300);
    errlog_enable = 1'b0;
    idle(2);
    if (errlog_q.size() != int'(ErrlogDepth)) fail("error log model did not fill");
    expect_read(32'h040, 32'h1, RespOkay, "IRQ_STATUS error bit");
    expect_write(32'h044, 32'h1, 4'hf, RespOkay, "IRQ_ENABLE");
    idle(2);
    if (irq != 3'b001) fail("irq_o[0] not raised for a logged error");
    expect_write(32'h040, 32'h1, 4'hf, RespOkay, "IRQ_STATUS clear");
    expect_read(32'h040, 32'h0, RespOkay, "IRQ_STATUS cleared");
    idle(2);
    if (irq != 3'b000) fail("irq_o[0] stays after clear");
    // pops while entries keep arriving, so that some land in the same cycle
    for (int n = 0; n < int'(ErrlogDepth) / 2; n++) begin
      expect_read(32'h058, errlog_q[0][63:32], RespOkay, "ERRLOG_TIME");
    end
    errlog_percent = 20;
    errlog_enable  = 1'b1;
    for (int n = 0; n < 40; n++) begin
      while (errlog_q.size() == 0) idle(1);
      head_time = errlog_q[0][63:32];
      lite_read(32'h058, data, resp);
      if (resp !== RespOkay || data !== head_time) fail("ERRLOG_TIME wrong under new entries");
    end
    errlog_enable  = 1'b0;
    errlog_percent = 10;
    idle(2);
    while (errlog_q.size() != 0) begin
      expect_read(32'h050, errlog_q.size(), RespOkay, "ERRLOG_COUNT");
      expect_read(32'h054, errlog_q[0][31:0], RespOkay, "ERRLOG_ENTRY");
      head_time = errlog_q[0][63:32];
      lite_read(32'h058, data, resp);
      if (resp !== RespOkay || data !== head_time) fail("ERRLOG_TIME wrong");
      if ($urandom_range(0, 2) == 0) begin
        errlog_enable = 1'b1;
        idle($urandom_range(1, 20));
        errlog_enable = 1'b0;
        idle(2);
      end
    end
    expect_read(32'h050, 32'h0, RespOkay, "ERRLOG_COUNT empty");
    expect_read(32'h058, 32'h0, RespOkay, "ERRLOG_TIME empty");
    expect_read(32'h040, 32'h1, RespOkay, "IRQ_STATUS error bit again");
    expect_write(32'h040, 32'h1, 4'hf, RespOkay, "IRQ_STATUS clear");
    expect_write(32'h044, 32'h0, 4'hf, RespOkay, "IRQ_ENABLE");
  endtask


  task automatic window_read(int p, int index, logic [1:0] want);
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] expect_value;
    longint requests_before;
    requests_before = requests;
    expect_value = mod_value(p, index);
    lite_read(window_addr(p, index), data, resp);
    if (aborted) return;
    if (resp !== want)
      fail($sformatf("window %0d index %0d: response %0d, expected %0d", p, index, resp, want));
    else if (want == RespOkay && data !== expect_value) begin
      fail($sformatf("window %0d index %0d: read %h, expected %h", p, index, data, expect_value));
    end
    if (requests != requests_before + ((mod_mode == ModMute && net_ready_percent == 0) ? 0 : 1)) begin
      fail("window read sent a wrong number of requests");
    end
    if (want == RespOkay && measure) begin
      // the block's own cycles given in the specification's round-trip table
      if (request_cycle - ar_accept_cycle != 2 || r_valid_cycle - response_cycle != 1) begin
        fail($sformatf(
             "module read took %0d cycles out and %0d back in the register block",
             request_cycle - ar_accept_cycle,
             r_valid_cycle - response_cycle
             ));
      end
      measured_out  = request_cycle - ar_accept_cycle;
      measured_back = r_valid_cycle - response_cycle;
    end
  endtask

  task automatic window_write(int p, int index, logic [31:0] value, logic [3:0] strb,
                              logic [1:0] want);
    logic [1:0] resp;
    longint requests_before;
    requests_before = requests;
    lite_write(window_addr(p, index), value, strb, resp);
    if (aborted) return;
    if (resp !== want)
      fail($sformatf("window %0d index %0d: write response %0d, expected %0d", p, index, resp, want
           ));
    if (strb != 4'hf && requests != requests_before) fail("partial window write sent a request");
  endtask

  task automatic test_windows();
    int p;
    int index;
    logic [31:0] value;
    mod_mode = ModNormal;
    expect_write(32'h024, 32'd200, 4'hf, RespOkay, "MOD_TIMEOUT");
    // the block's own cycles in a read, with every other party answering at once
    measure = 1'b1;
    open_percent = 100;
    net_ready_percent = 100;
    for (int n = 0; n < 8; n++)
      window_read($urandom_range(0, Acq - 1), $urandom_range(0, 1023), RespOkay);
    measure = 1'b0;
    open_percent = 70;
    net_ready_percent = 70;

    // round trips with random delays, stray responses on the network
    stray_percent = 5;
    for (int n = 0; n < 60; n++) begin
      p = $urandom_range(0, Acq - 1);
      index = $urandom_range(0, 1023);
      if ($urandom_range(0, 1) == 0) begin
        window_read(p, index, RespOkay);
      end else begin
        value = $urandom;
        window_write(p, index, value, 4'hf, RespOkay);
        if (mod_value(p, index) != value) fail("window write did not reach the module");
        window_read(p, index, RespOkay);
      end
    end
    stray_percent = 0;
    if (opens != closes + timeouts) fail("tags opened and freed do not match");

    // partial strobes
    for (int n = 0; n < 4; n++) begin
      longint opened;
      opened = opens;
      window_write($urandom_range(0, Acq - 1), $urandom_range(0, 1023), $urandom, 4'($urandom_range(
                   0, 14)), RespSlverr);
      if (opens != opened) fail("partial window write opened a tag");
    end

    // error responses
    mod_mode = ModError;
    window_read($urandom_range(0, Acq - 1), $urandom_range(0, 1023), RespSlverr);
    window_write($urandom_range(0, Acq - 1), $urandom_range(0, 1023), $urandom, 4'hf, RespSlverr);

    // no response: timeout, with the error reported, then a late response that is dropped
    for (int n = 0; n < 4; n++) begin
      longint timed;
      mod_mode = (n < 2) ? ModMute : ModLate;
      p = $urandom_range(0, Acq - 1);
      index = $urandom_range(0, 1023);
      timed = timeouts;
      err_seen = 1'b0;
      if (n % 2 == 0) window_read(p, index, RespSlverr);
      else window_write(p, index, $urandom, 4'hf, RespSlverr);
      if (timeouts != timed + 1) fail("access ended without the tag timing out");
      if (!err_seen || err_seen_value.cause != ErrModuleTimeout ||
          err_seen_value.port != PortIdBits'(p) || err_seen_value.info != ErrInfoBits'(index)) begin
        fail("module timeout not reported with its port and index");
      end
      // the next access reuses the tag on the same module, and a late answer arrives while
      // it waits
      mod_mode  = ModNormal;
      reuse_tag = 1'b1;
      window_read(p, (index + 1) % 1024, RespOkay);
      reuse_tag = 1'b0;
      idle(int'(sw_cfg.mod_timeout) + 20);
      window_read($urandom_range(0, Acq - 1), $urandom_range(0, 1023), RespOkay);
    end

    // the network holds the request until the tag times out: withdrawn, SLVERR, and not
    // reported, because the request never reached the module
    mod_mode = ModMute;
    net_ready_percent = 0;
    for (int n = 0; n < 2; n++) begin
      longint timed;
      timed = timeouts;
      err_seen = 1'b0;
      if (n == 0) window_read($urandom_range(0, Acq - 1), $urandom_range(0, 1023), RespSlverr);
      else window_write($urandom_range(0, Acq - 1), $urandom_range(0, 1023), $urandom, 4'hf,
                        RespSlverr);
      idle(3);
      if (host_req_valid) fail("request still offered after its timeout");
      if (timeouts != timed + 1) fail("unsent access ended without the tag timing out");
      if (err_seen) fail("timeout of an access that was never sent reported");
    end
    net_ready_percent = 70;
    mod_mode = ModNormal;
    window_read($urandom_range(0, Acq - 1), $urandom_range(0, 1023), RespOkay);
  endtask


  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      err_seen = 1'b1;
      err_seen_value = err;
    end
  end

  // containment: an access to a fenced module ends with SLVERR at once, without a request, a
  // tag or a timeout, whether it starts during the fence or is waiting when the fence rises
  task automatic test_fence();
    int p;
    logic [31:0] data;
    logic [1:0] resp;
    longint requests_before;
    longint opens_before;
    longint closes_before;
    longint timeouts_before;
    longint started;
    expect_write(32'h024, 32'd300, 4'hf, RespOkay, "MOD_TIMEOUT");
    mod_mode = ModNormal;
    open_percent = 70;
    net_ready_percent = 70;
    p = $urandom_range(0, Acq - 1);

    // started while fenced
    fence[p] = 1'b1;
    requests_before = requests;
    opens_before = opens;
    err_seen = 1'b0;
    started = cycle;
    lite_read(window_addr(p, 5), data, resp);
    if (resp !== RespSlverr || data !== '0) fail("read of a fenced module not SLVERR with data 0");
    lite_write(window_addr(p, 6), 32'h1234_5678, 4'hf, resp);
    if (resp !== RespSlverr) fail("write to a fenced module not SLVERR");
    if (requests != requests_before || opens != opens_before)
      fail("access to a fenced module sent a request or took a tag");
    if (!quiet[p]) fail("fenced port not quiet with no access open");
    fence[p] = 1'b0;
    window_read((p + 1) % Acq, 7, RespOkay);

    // waiting for its response when the fence rises, and the late answer is ignored
    for (int n = 0; n < 4; n++) begin
      mod_mode = (n % 2 == 0) ? ModMute : ModLate;
      open_percent = (n == 3) ? 0 : 70;
      requests_before = requests;
      opens_before = opens;
      closes_before = closes;
      timeouts_before = timeouts;
      err_seen = 1'b0;
      fork
        begin
          if (n == 1) lite_write(window_addr(p, 8 + n), $urandom, 4'hf, resp);
          else lite_read(window_addr(p, 8 + n), data, resp);
        end
        begin
          // the access is waiting for its response, or for a tag in the last round
          if (n == 3) idle(20);
          else while (requests == requests_before) idle(1);
          idle($urandom_range(1, 30));
          if (n != 3 && quiet[p]) fail("port quiet with an access open to it");
          if (n == 3 && !quiet[p]) fail("port not quiet with only an access held at the port");
          fence[p] = 1'b1;
          started = cycle;
        end
      join
      if (resp !== RespSlverr) fail($sformatf("access waiting at the fence ended with %0d", resp));
      if (cycle - started > 6) fail($sformatf("access ended %0d cycles after the fence",
                                              cycle - started));
      idle(3);
      if (!quiet[p]) fail("fenced port not quiet after its access ended");
      if (timeouts != timeouts_before || err_seen) fail("fenced access timed out");
      if (n == 3 && opens != opens_before) fail("access refused at the fence still took a tag");
      if (n != 3 && closes != closes_before + 1) fail("tag of the fenced access not closed once");
      fence[p] = 1'b0;
      open_percent = 70;
      mod_mode = ModNormal;
      idle(20);
      window_read(p, 12, RespOkay);
    end
    if (opens != closes + timeouts) fail("tags opened and freed do not match after the fences");
  endtask

  function automatic logic [31:0] cc_value(int port, int index);
    return 32'ha500_0000 ^ (32'(port) << 16) ^ 32'(index * 7919);
  endfunction

  function automatic cc_item_t cc_new(logic [31:0] addr, logic [31:0] data, logic [3:0] strb,
                                      int gap);
    cc_item_t item;
    item.addr = addr;
    item.data = data;
    item.strb = strb;
    item.gap = gap;
    item.aw_cycle = -1;
    item.w_cycle = -1;
    item.hs_cycle = -1;
    item.valid_cycle = -1;
    item.done_cycle = -1;
    item.resp = 2'bxx;
    item.rdata = 'x;
    return item;
  endfunction

  function automatic bit cc_is_window(logic [31:0] addr);
    return addr[31:16] == 16'h1;
  endfunction

  // a fresh register index for every window access, so that each names its own request
  function automatic cc_item_t cc_window(bit write, int port, int gap);
    int index;
    logic [31:0] data;
    index = cc_index;
    cc_index = (cc_index + 1) % 1024;
    data = $urandom;
    if (write) begin
      cc_wdata[1024+index] = data;
      cc_req.delete(1024 + index);
    end else begin
      cc_req.delete(index);
    end
    cc_key_seq[write*1024+index] = write ? cc_wr.size() : cc_rd.size();
    return cc_new(window_addr(port, index), data, 4'hf, gap);
  endfunction

  // a scripted run: every access is driven in turn after its gap, and the run ends when every
  // response is taken
  task automatic cc_run(int limit);
    longint deadline;
    deadline = cycle + limit;
    cc_rd_seq_last = -1;
    cc_wr_seq_last = -1;
    fork
      begin
        for (int n = 0; n < cc_rd.size(); n++) begin
          reg_req.ar_valid = 1'b0;
          repeat (cc_rd[n].gap) @(negedge clk);
          reg_req.ar_valid = 1'b1;
          reg_req.ar_addr  = cc_rd[n].addr;
          reg_req.ar_prot  = 3'b000;
          do @(posedge clk); while (!reg_rsp.ar_ready && cycle < deadline && rst_n);
          if (!rst_n) break;
          cc_rd[n].hs_cycle = cycle;
          @(negedge clk);
        end
        reg_req.ar_valid = 1'b0;
      end
      begin
        for (int n = 0; n < cc_wr.size(); n++) begin
          reg_req.aw_valid = 1'b0;
          repeat ($urandom_range(0, cc_wr[n].gap)) @(negedge clk);
          reg_req.aw_valid = 1'b1;
          reg_req.aw_addr  = cc_wr[n].addr;
          reg_req.aw_prot  = 3'b000;
          do @(posedge clk); while (!reg_rsp.aw_ready && cycle < deadline && rst_n);
          if (!rst_n) break;
          cc_wr[n].aw_cycle = cycle;
          @(negedge clk);
        end
        reg_req.aw_valid = 1'b0;
      end
      begin
        for (int n = 0; n < cc_wr.size(); n++) begin
          reg_req.w_valid = 1'b0;
          repeat (cc_wr[n].gap) @(negedge clk);
          reg_req.w_valid = 1'b1;
          reg_req.w_data  = cc_wr[n].data;
          reg_req.w_strb  = cc_wr[n].strb;
          do @(posedge clk); while (!reg_rsp.w_ready && cycle < deadline && rst_n);
          if (!rst_n) break;
          cc_wr[n].w_cycle = cycle;
          @(negedge clk);
        end
        reg_req.w_valid = 1'b0;
      end
      begin
        int n;
        n = 0;
        while (n < cc_rd.size() && cycle < deadline && rst_n) begin
          @(negedge clk);
          reg_req.r_ready = ($urandom_range(0, 99) < cc_ready_percent);
          @(posedge clk);
          if (reg_rsp.r_valid) begin
            if (cc_rd[n].hs_cycle < 0) fail("R before the address of its read");
            if (cc_rd[n].valid_cycle < 0) cc_rd[n].valid_cycle = cycle;
            if (reg_req.r_ready) begin
              cc_rd[n].resp = reg_rsp.r_resp;
              cc_rd[n].rdata = reg_rsp.r_data;
              cc_rd[n].done_cycle = cycle;
              n++;
            end
          end
        end
        @(negedge clk);
        reg_req.r_ready = 1'b0;
      end
      begin
        int n;
        n = 0;
        while (n < cc_wr.size() && cycle < deadline && rst_n) begin
          @(negedge clk);
          reg_req.b_ready = ($urandom_range(0, 99) < cc_ready_percent);
          @(posedge clk);
          if (reg_rsp.b_valid) begin
            if (cc_wr[n].aw_cycle < 0 || cc_wr[n].w_cycle < 0) fail("B before its write");
            if (cc_wr[n].valid_cycle < 0) cc_wr[n].valid_cycle = cycle;
            if (reg_req.b_ready) begin
              cc_wr[n].resp = reg_rsp.b_resp;
              cc_wr[n].done_cycle = cycle;
              n++;
            end
          end
        end
        @(negedge clk);
        reg_req.b_ready = 1'b0;
      end
    join
    // a reset ends the run
    if (!rst_n) return;
    if (cycle >= deadline) fail("accesses still outstanding at the end of the run");
    // nothing more is answered
    repeat (20) begin
      @(posedge clk);
      if (reg_rsp.r_valid || reg_rsp.b_valid) fail("response with no access outstanding");
    end
    @(negedge clk);
    foreach (cc_wr[n]) cc_wr[n].hs_cycle = (cc_wr[n].aw_cycle > cc_wr[n].w_cycle) ?
        cc_wr[n].aw_cycle : cc_wr[n].w_cycle;
  endtask

  // the cycle in which a window access ended, by the first of fence, timeout and response
  function automatic bit cc_fenced_in(int port, longint from, longint to);
    for (longint c = from; c <= to; c++) if (cc_fenced[port].exists(c)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit cc_unsent_timeout_in(int port, longint from, longint to);
    for (longint c = from; c <= to; c++) if (cc_unsent_timeout[port].exists(c)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit cc_take_report(int port, int index);
    foreach (cc_err[i]) begin
      if (cc_err[i].port == PortIdBits'(port) && cc_err[i].info == ErrInfoBits'(index)) begin
        cc_err.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the expected response of a window access, and its read data
  function automatic void cc_expect_window(cc_item_t item, bit write, output logic [1:0] resp,
                                           output logic [31:0] data, output bit known);
    int port;
    int index;
    int key;
    cc_req_t r;
    longint stop;
    port = int'(item.addr[15:12]);
    index = int'(item.addr[11:2]);
    key = write * 1024 + index;
    resp = RespSlverr;
    data = '0;
    known = 1'b1;
    if (write && item.strb != 4'hf) begin
      if (cc_req.exists(key)) fail("partial window write sent a request");
      return;
    end
    if (!cc_req.exists(key)) begin
      // never sent: a fence while it was held or waited, or a timeout before the network took
      // it, which is not reported
      if (!cc_unsent_timeout_in(port, item.hs_cycle, item.valid_cycle) &&
          !cc_fenced_in(port, item.hs_cycle, item.valid_cycle)) begin
        fail($sformatf("window %0d index %0d: not sent, with neither fence nor timeout", port,
                       index));
      end
      return;
    end
    r = cc_req[key];
    stop = r.rsp_cycle;
    if (r.timeout_cycle >= 0 && (stop < 0 || r.timeout_cycle <= stop)) stop = r.timeout_cycle;
    if (stop < 0) stop = item.valid_cycle;
    if (cc_fenced_in(port, r.req_cycle, stop)) return;
    if (r.timeout_cycle >= 0 && (r.rsp_cycle < 0 || r.timeout_cycle <= r.rsp_cycle)) begin
      if (!cc_take_report(port, index)) begin
        fail($sformatf("window %0d index %0d: timeout not reported", port, index));
      end
      return;
    end
    if (r.rsp_cycle < 0) begin
      fail($sformatf("window %0d index %0d: answered with no response or timeout", port, index));
      known = 1'b0;
      return;
    end
    resp = r.error ? RespSlverr : RespOkay;
    data = (r.error || write) ? '0 : r.data;
  endfunction

  task automatic cc_check();
    logic [1:0] resp;
    logic [31:0] data;
    bit known;
    foreach (cc_rd[n]) begin
      if (cc_rd[n].done_cycle < 0) continue;
      if (cc_is_window(cc_rd[n].addr)) begin
        cc_expect_window(cc_rd[n], 1'b0, resp, data, known);
      end else if (cc_rd[n].addr == 32'h000) begin
        resp = RespOkay;
        data = 32'h4352_4e53;
        known = 1'b1;
      end else if (cc_rd[n].addr == 32'h0fc) begin
        resp = RespSlverr;
        data = cc_rd[n].rdata;
        known = 1'b1;
      end else begin
        // the errlog read, whose value the errlog test checks
        resp = RespOkay;
        data = cc_rd[n].rdata;
        known = 1'b1;
      end
      if (known && (cc_rd[n].resp !== resp || cc_rd[n].rdata !== data)) begin
        fail($sformatf("read %0d of %h: %0d %h, expected %0d %h", n, cc_rd[n].addr, cc_rd[n].resp,
                       cc_rd[n].rdata, resp, data));
      end
      if (n > 0 && cc_rd[n].valid_cycle <= cc_rd[n-1].done_cycle) fail("R out of order");
      cc_checked++;
    end
    foreach (cc_wr[n]) begin
      if (cc_wr[n].done_cycle < 0) continue;
      if (cc_is_window(cc_wr[n].addr)) begin
        cc_expect_window(cc_wr[n], 1'b1, resp, data, known);
      end else begin
        resp = RespOkay;
        known = 1'b1;
      end
      if (known && cc_wr[n].resp !== resp) begin
        fail($sformatf("write %0d of %h: %0d, expected %0d", n, cc_wr[n].addr, cc_wr[n].resp,
                       resp));
      end
      if (n > 0 && cc_wr[n].valid_cycle <= cc_wr[n-1].done_cycle) fail("B out of order");
      cc_checked++;
    end
    if (cc_err.size() != 0) fail($sformatf("%0d module timeouts reported for no access",
                                           cc_err.size()));
    cc_err.delete();
  endtask

  task automatic cc_begin();
    concurrent = 1'b1;
    cc_key_seq.delete();
    cc_opens.delete();
    cc_rd.delete();
    cc_wr.delete();
    cc_err.delete();
    cc_rsp.delete();
    cc_rsp_due.delete();
    cc_rsp_key.delete();
    for (int p = 0; p < Acq; p++) begin
      cc_mode[p] = CcNormal;
      cc_delay_min[p] = 1;
      cc_delay_max[p] = 40;
      cc_fenced[p].delete();
      cc_unsent_timeout[p].delete();
    end
    cc_ready_percent = 100;
  endtask

  // every tag free again, and each opened one freed once
  task automatic cc_end();
    idle(80);
    for (int t = 0; t < int'(ModTags); t++) if (tag_busy[t]) fail("tag still open after the run");
    if (opens != closes + timeouts) fail("tags opened and freed do not match");
    for (int p = 0; p < Acq; p++) if (!quiet[p]) fail("port not quiet after the run");
    cc_rsp.delete();
    cc_rsp_due.delete();
    cc_rsp_key.delete();
    concurrent = 1'b0;
  endtask

  // network and module model of the runs
  always @(posedge clk) begin
    if (rst_n && concurrent) begin
      if (host_rsp_valid && cc_rsp_key_now >= 0 && cc_req.exists(cc_rsp_key_now) &&
          cc_req[cc_rsp_key_now].rsp_cycle < 0) begin
        cc_req[cc_rsp_key_now].rsp_cycle = cycle;
      end
      if (mod_timeout && cc_tag_key[mod_timeout_tag] >= 0 &&
          cc_req.exists(cc_tag_key[mod_timeout_tag])) begin
        cc_req[cc_tag_key[mod_timeout_tag]].timeout_cycle = cycle;
      end
      // a tag opened whose request has not been sent
      if (mod_timeout && cc_tag_key[mod_timeout_tag] == -2) begin
        cc_unsent_timeout[cc_tag_port[mod_timeout_tag]][cycle] = 1'b1;
      end
      // a pulse for an access that its response has already ended
      if (mod_timeout && cc_tag_key[mod_timeout_tag] >= 0 &&
          cc_req.exists(cc_tag_key[mod_timeout_tag]) &&
          cc_req[cc_tag_key[mod_timeout_tag]].rsp_cycle >= 0 &&
          cc_req[cc_tag_key[mod_timeout_tag]].rsp_cycle < cycle) begin
        cc_pulse_after_end++;
      end
      if (mod_timeout) cc_tag_key[mod_timeout_tag] = -1;
      if (mod_close) cc_tag_key[mod_close_tag] = -1;
      for (int p = 0; p < Acq; p++) if (fence[p]) cc_fenced[p][cycle] = 1'b1;
      if (err_valid) cc_err.push_back(err);
      if (mod_timeout && fence[tag_port[mod_timeout_tag]]) cc_both++;
      if (errlog_pop) begin
        cc_pop_cycle = cycle;
        cc_pops++;
      end
      if (host_req_valid && host_req_ready) begin
        crn_ctl_msg_t m;
        crn_ctl_msg_t r;
        int port;
        int index;
        int key;
        int delay;
        m = host_req_msg;
        port = int'(m.dst);
        index = int'(m.payload[41:32]);
        key = (m.opcode == OpRegWrite) * 1024 + index;
        if (m.src != NodeBits'(NodeHost)) fail("request source is not the host");
        if (m.dst >= NodeBits'(Acq)) fail("request to a node that is no module");
        if (fence[port]) fail("request sent to a fenced module");
        if (!tag_busy[m.tag[1:0]] || tag_port[m.tag[1:0]] != port) begin
          fail("request carries a tag that is not open for its module");
        end
        if (cc_req.exists(key)) fail($sformatf("second request for window index %0d", index));
        // requests leave in the order of the opens, and only an ended access is passed over
        begin
          bit found;
          found = 1'b0;
          while (cc_opens.size() != 0 && !found) begin
            cc_open_t o;
            o = cc_opens.pop_front();
            if (o.id == cc_open_id[m.tag[1:0]] && o.tag == int'(m.tag[1:0])) begin
              found = 1'b1;
            end else if (tag_busy[o.tag] && cc_open_id[o.tag] == o.id &&
                         !cc_fenced_in(o.port, o.cycle, cycle)) begin
              fail($sformatf("request of tag %0d sent ahead of the older access of tag %0d",
                             m.tag[1:0], o.tag));
            end
          end
          if (!found) fail("request for a tag with no open waiting to be sent");
        end
        if (!cc_key_seq.exists(key)) fail("request for no access of the run");
        // each channel's requests follow its address handshakes
        if (m.opcode == OpRegWrite) begin
          if (cc_key_seq[key] <= cc_wr_seq_last) fail("write request out of order");
          cc_wr_seq_last = cc_key_seq[key];
        end else begin
          if (cc_key_seq[key] <= cc_rd_seq_last) fail("read request out of order");
          cc_rd_seq_last = cc_key_seq[key];
        end
        cc_req[key] = '{req_cycle: cycle, rsp_cycle: -1, timeout_cycle: -1, data: '0,
                        error: (cc_mode[port] == CcError)};
        cc_tag_key[m.tag[1:0]] = key;
        cc_tag_msg[m.tag[1:0]] = m.tag;
        r = '0;
        r.src = m.dst;
        r.dst = NodeBits'(NodeHost);
        r.tag = m.tag;
        if (m.opcode == OpRegWrite) begin
          r.opcode = OpRegWriteResp;
          if (m.payload[31:0] != cc_wdata[key]) fail("window write request with other data");
          cc_mem[port*1024+index] = m.payload[31:0];
        end else begin
          r.opcode = OpRegReadResp;
          if (m.payload[31:0] != 0) fail("read request with data");
          if (!cc_mem.exists(port * 1024 + index)) cc_mem[port*1024+index] = cc_value(port, index);
          r.payload[31:0] = cc_mem[port*1024+index];
          cc_req[key].data = r.payload[31:0];
        end
        r.payload[PayloadErrorBit] = (cc_mode[port] == CcError);
        // a mute module answers after the timeout, and the late answer must be dropped
        delay = $urandom_range(cc_delay_min[port], cc_delay_max[port]);
        if (cc_mode[port] == CcMute) delay = int'(sw_cfg.mod_timeout) + $urandom_range(1, 20);
        cc_rsp.push_back(r);
        cc_rsp_due.push_back(cycle + delay);
        cc_rsp_key.push_back(key);
      end
      if (mod_open && mod_ready) begin
        cc_open_count++;
        cc_open_id[mod_tag] = cc_open_count;
        cc_tag_key[mod_tag] = -2;
        cc_tag_port[mod_tag] = int'(mod_port);
        cc_opens.push_back('{tag: int'(mod_tag), id: cc_open_count, port: int'(mod_port),
                             cycle: cycle});
      end
    end
  end

  // runs of random accesses, out-of-order answers, backpressure, a mute and an erring module
  task automatic cc_random(int reads, int writes, int max_gap);
    for (int n = 0; n < reads; n++) begin
      int pick;
      pick = $urandom_range(0, 9);
      if (pick < 7) cc_rd.push_back(cc_window(1'b0, $urandom_range(0, Acq - 1),
                                              $urandom_range(0, max_gap)));
      else if (pick < 9) cc_rd.push_back(cc_new(32'h000, 0, 4'hf, $urandom_range(0, max_gap)));
      else cc_rd.push_back(cc_new(32'h0fc, 0, 4'hf, $urandom_range(0, max_gap)));
    end
    for (int n = 0; n < writes; n++) begin
      int pick;
      cc_item_t item;
      pick = $urandom_range(0, 9);
      if (pick < 7) begin
        cc_wr.push_back(cc_window(1'b1, $urandom_range(0, Acq - 1), $urandom_range(0, max_gap)));
      end else if (pick < 8) begin
        item = cc_window(1'b1, $urandom_range(0, Acq - 1), $urandom_range(0, max_gap));
        item.strb = 4'($urandom_range(0, 14));
        cc_wr.push_back(item);
      end else begin
        cc_wr.push_back(cc_new(32'h018, $urandom, 4'hf, $urandom_range(0, max_gap)));
      end
    end
  endtask

  task automatic test_outstanding();
    int p;
    int q;
    logic [31:0] value;
    logic [31:0] weights;
    longint first_rsp;
    expect_write(32'h024, 32'd150, 4'hf, RespOkay, "MOD_TIMEOUT");
    for (int t = 0; t < int'(ModTags); t++) cc_tag_key[t] = -1;

    // the block's own cycles with accesses queued behind the measured read
    cc_begin();
    open_percent = 100;
    net_ready_percent = 100;
    for (int n = 0; n < 6; n++) cc_rd.push_back(cc_window(1'b0, n % Acq, 0));
    cc_delay_min[0] = 6;
    cc_delay_max[0] = 6;
    cc_run(400);
    cc_check();
    if (cc_req[int'(cc_rd[0].addr[11:2])].req_cycle - cc_rd[0].hs_cycle != 2 ||
        cc_rd[0].valid_cycle - cc_req[int'(cc_rd[0].addr[11:2])].rsp_cycle != 1) begin
      fail($sformatf("module read with reads behind it took %0d cycles out and %0d back",
                     cc_req[int'(cc_rd[0].addr[11:2])].req_cycle - cc_rd[0].hs_cycle,
                     cc_rd[0].valid_cycle - cc_req[int'(cc_rd[0].addr[11:2])].rsp_cycle));
    end
    cc_end();

    // a write and then a read of the same module register, both outstanding
    cc_begin();
    p = $urandom_range(0, Acq - 1);
    cc_wr.push_back(cc_window(1'b1, p, 0));
    cc_rd.push_back(cc_new(window_addr(p, int'(cc_wr[0].addr[11:2])), 0, 4'hf, 1));
    cc_key_seq[int'(cc_wr[0].addr[11:2])] = 0;
    cc_req.delete(int'(cc_wr[0].addr[11:2]));
    cc_run(400);
    cc_check();
    if (cc_rd[0].rdata !== cc_wr[0].data || cc_rd[0].resp !== RespOkay) begin
      fail("read behind a write of the same module register did not return the written value");
    end
    if (cc_rd[0].hs_cycle <= cc_wr[0].hs_cycle) fail("read was not taken after the write");
    cc_end();

    // switch registers behind an outstanding module read: the errlog read removes its entry
    // at once and answers after the module read, the switch write acts and answers at once
    errlog_enable = 1'b1;
    errlog_percent = 100;
    while (errlog_q.size() == 0) idle(1);
    errlog_enable = 1'b0;
    errlog_percent = 10;
    cc_begin();
    p = $urandom_range(0, Acq - 1);
    cc_delay_min[p] = 40;
    cc_delay_max[p] = 40;
    cc_rd.push_back(cc_window(1'b0, p, 0));
    cc_rd.push_back(cc_new(32'h058, 0, 4'hf, 0));
    weights = $urandom & 32'h00ff_ffff;
    cc_wr.push_back(cc_new(32'h018, weights, 4'hf, 6));
    cc_pop_cycle = -1;
    cc_run(400);
    cc_check();
    if (cc_pop_cycle < 0 || cc_pop_cycle != cc_rd[1].hs_cycle + 1 ||
        cc_pop_cycle >= cc_rd[0].valid_cycle) begin
      fail("errlog read behind a module read did not take effect in its own cycle");
    end
    if (cc_wr[0].valid_cycle != cc_wr[0].hs_cycle + 2 ||
        cc_wr[0].valid_cycle >= cc_rd[0].valid_cycle)
      fail("switch write behind a module read did not answer at once");
    if ({sw_cfg.weight[2], sw_cfg.weight[1], sw_cfg.weight[0]} != weights[23:0])
      fail("switch write behind a module read had no effect");
    cc_end();
    while (errlog_q.size() != 0) begin
      expect_read(32'h058, errlog_q[0][63:32], RespOkay, "ERRLOG_TIME drain");
    end
    expect_write(32'h040, 32'h1, 4'hf, RespOkay, "IRQ_STATUS clear");

    // every module tag in use: the next read waits at the port and the one behind it is not
    // taken, while the write channel goes on
    cc_begin();
    p = $urandom_range(0, Acq - 1);
    cc_delay_min[p] = 60;
    cc_delay_max[p] = 60;
    for (int n = 0; n < int'(ModTags) + 2; n++) cc_rd.push_back(cc_window(1'b0, p, 0));
    cc_wr.push_back(cc_new(32'h018, weights, 4'hf, 10));
    cc_run(1000);
    cc_check();
    first_rsp = -1;
    for (int n = 0; n < int'(ModTags); n++) begin
      longint c;
      c = cc_req[int'(cc_rd[n].addr[11:2])].rsp_cycle;
      if (first_rsp < 0 || c < first_rsp) first_rsp = c;
    end
    if (cc_req[int'(cc_rd[ModTags].addr[11:2])].req_cycle <= first_rsp ||
        cc_rd[ModTags+1].hs_cycle <= first_rsp) begin
      fail("a read went ahead with every module tag in use");
    end
    if (cc_wr[0].valid_cycle != cc_wr[0].hs_cycle + 2 || cc_wr[0].done_cycle >= first_rsp)
      fail("the write channel waited for a module tag");
    cc_end();

    // accesses to a module that is fenced while several are outstanding, the others unharmed
    cc_begin();
    p = $urandom_range(0, Acq - 1);
    q = (p + 1) % Acq;
    cc_delay_min[p] = 30;
    cc_delay_max[p] = 30;
    cc_delay_min[q] = 30;
    cc_delay_max[q] = 30;
    for (int n = 0; n < 3; n++) cc_rd.push_back(cc_window(1'b0, p, 0));
    cc_rd.push_back(cc_window(1'b0, q, 0));
    cc_wr.push_back(cc_window(1'b1, p, 0));
    fork
      cc_run(600);
      begin
        idle(14);
        fence[p] = 1'b1;
        idle(10);
        fence[p] = 1'b0;
      end
    join
    cc_check();
    for (int n = 0; n < 3; n++) if (cc_rd[n].resp !== RespSlverr) fail("fenced read not SLVERR");
    if (cc_wr[0].resp !== RespSlverr) fail("fenced write not SLVERR");
    if (cc_rd[3].resp !== RespOkay) fail("read of another module harmed by the fence");
    cc_end();

    // the request queue full of requests that the network holds, one withdrawn by a fence: the
    // next access waits for room although its tag is free, and the withdrawn one is never sent
    cc_begin();
    p = $urandom_range(0, Acq - 1);
    q = (p + 1) % Acq;
    open_percent = 100;
    net_ready_percent = 0;
    cc_rd.push_back(cc_window(1'b0, q, 0));
    cc_rd.push_back(cc_window(1'b0, p, 0));
    for (int n = 0; n < int'(ModTags) - 1; n++) cc_rd.push_back(cc_window(1'b0, q, 0));
    fork
      cc_run(600);
      begin
        longint opened;
        idle(3 * ModTags);
        fence[p] = 1'b1;
        idle(2);
        fence[p] = 1'b0;
        opened = cc_open_count;
        idle(20);
        if (cc_open_count != opened || tag_busy.sum() with (int'(item)) == int'(ModTags)) begin
          fail("access opened with the request queue full, or the withdrawn tag not freed");
        end
        net_ready_percent = 100;
      end
    join
    cc_check();
    if (cc_rd[1].resp !== RespSlverr || cc_req.exists(int'(cc_rd[1].addr[11:2])))
      fail("withdrawn access was sent or not answered with SLVERR");
    cc_end();
    open_percent = 70;
    net_ready_percent = 70;

    // the fence rises in the cycle of the access's timeout: SLVERR, and no timeout reported
    expect_write(32'h024, 32'd100, 4'hf, RespOkay, "MOD_TIMEOUT");
    for (int n = 0; n < 3; n++) begin
      longint both;
      cc_begin();
      p = $urandom_range(0, Acq - 1);
      cc_mode[p] = CcMute;
      both = cc_both;
      cc_rd.push_back(cc_window(1'b0, p, 0));
      if (n == 1) cc_wr.push_back(cc_window(1'b1, p, 0));
      fork
        cc_run(600);
        begin
          // the tag model reports a tag at the falling edge at which its age reaches the limit
          bit done;
          done = 1'b0;
          while (!done) begin
            @(negedge clk);
            for (int t = 0; t < int'(ModTags); t++) begin
              if (tag_busy[t] && tag_port[t] == p &&
                  tag_age[t] == longint'(sw_cfg.mod_timeout)) begin
                done = 1'b1;
              end
            end
            if (done) fence[p] = 1'b1;
          end
          idle(4);
          fence[p] = 1'b0;
        end
      join
      cc_check();
      if (cc_both == both) fail("fence and timeout did not meet in one cycle");
      if (cc_rd[0].resp !== RespSlverr) fail("access fenced at its timeout not SLVERR");
      cc_end();
    end
    expect_write(32'h024, 32'd150, 4'hf, RespOkay, "MOD_TIMEOUT");

    // random runs: a mute module whose answers come after the timeout, an erring module,
    // stray responses, backpressure on every channel
    for (int run = 0; run < 6; run++) begin
      cc_begin();
      cc_mode[$urandom_range(0, Acq - 1)] = CcMute;
      cc_mode[$urandom_range(0, Acq - 1)] = CcError;
      cc_ready_percent = (run % 3 == 0) ? 15 : $urandom_range(40, 100);
      net_ready_percent = $urandom_range(30, 100);
      open_percent = $urandom_range(60, 100);
      stray_percent = 3;
      cc_random(120, 120, (run % 2 == 0) ? 0 : 4);
      cc_run(40000);
      cc_check();
      stray_percent = 0;
      cc_end();
    end

    // random runs with fences of random modules, raised and dropped under traffic
    expect_write(32'h024, 32'd2000, 4'hf, RespOkay, "MOD_TIMEOUT");
    for (int run = 0; run < 6; run++) begin
      cc_begin();
      cc_ready_percent = $urandom_range(30, 100);
      net_ready_percent = (run % 2 == 0) ? $urandom_range(5, 30) : $urandom_range(30, 100);
      open_percent = 100;
      cc_random(150, 150, 2);
      fork
        cc_run(40000);
        begin
          repeat (12) begin
            int f;
            idle($urandom_range(5, 60));
            f = $urandom_range(0, Acq - 1);
            fence[f] = 1'b1;
            idle($urandom_range(1, 30));
            fence[f] = 1'b0;
          end
        end
      join
      cc_check();
      cc_end();
    end
    net_ready_percent = 70;
    open_percent = 70;
    ready_percent = 100;
  endtask

  // Every response slot of both channels is taken by accesses that wait behind module q's
  // answer, so the next access to module p is held at the port. Module p is fenced and brought
  // up again while it is held. Its quiet must not wait for it, and it must end with SLVERR
  // without a tag or a request when it starts, after the module is up again.
  task automatic test_fence_held();
    int p;
    int q;
    int window;
    longint opened;
    expect_write(32'h024, 32'd0, 4'hf, RespOkay, "MOD_TIMEOUT");
    window = int'(ModTags) / 2;
    for (int round = 0; round < 2; round++) begin
      cc_begin();
      open_percent = 100;
      net_ready_percent = 100;
      p = $urandom_range(0, Acq - 1);
      q = (p + 1 + $urandom_range(0, Acq - 2)) % Acq;
      cc_delay_min[q] = 300;
      cc_delay_max[q] = 300;
      for (int n = 0; n < window; n++) cc_rd.push_back(cc_window(1'b0, q, 0));
      for (int n = 0; n < window; n++) cc_wr.push_back(cc_window(1'b1, q, 0));
      for (int n = window; n < 2 * int'(ModTags); n++) begin
        cc_rd.push_back(cc_new(32'h000, 0, 4'hf, 0));
        cc_wr.push_back(cc_new(32'h018, 32'h0001_0101, 4'hf, 0));
      end
      cc_rd.push_back(cc_window(1'b0, p, 0));
      cc_wr.push_back(cc_window(1'b1, p, 0));
      fork
        cc_run(2000);
        begin
          while (cc_rd[2*ModTags].hs_cycle < 0 || cc_wr[2*ModTags].w_cycle < 0 ||
                 cc_wr[2*ModTags].aw_cycle < 0) begin
            idle(1);
          end
          idle($urandom_range(1, 20));
          opened = cc_open_count;
          fence[p] = 1'b1;
          idle(2);
          if (!quiet[p]) fail("fenced port not quiet while an access to it is held at the port");
          idle((round == 0) ? 1 : $urandom_range(2, 40));
          fence[p] = 1'b0;
          if (reg_rsp.ar_ready || reg_rsp.aw_ready) fail("held accesses started too early");
        end
      join
      cc_check();
      if (cc_rd[2*ModTags].resp !== RespSlverr || cc_rd[2*ModTags].rdata !== '0 ||
          cc_req.exists(int'(cc_rd[2*ModTags].addr[11:2]))) begin
        fail("read held at the fence was sent or not answered with SLVERR");
      end
      if (cc_wr[2*ModTags].resp !== RespSlverr ||
          cc_req.exists(1024 + int'(cc_wr[2*ModTags].addr[11:2]))) begin
        fail("write held at the fence was sent or not answered with SLVERR");
      end
      if (cc_open_count != opened) fail("access held at the fence took a tag");
      if (cc_rd[0].resp !== RespOkay || cc_wr[0].resp !== RespOkay)
        fail("accesses to the other module harmed by the fence");
      cc_end();
    end
    open_percent = 70;
    net_ready_percent = 70;
  endtask

  // Module answers that come around the timeout, with MOD_TIMEOUT lowered, raised and set to 0
  // under traffic, so that timeout pulses meet accesses that their responses have just ended.
  // Such a pulse ends nothing and is not reported, no close is sent in the cycle of its tag's
  // pulse, and every tag is free at the end.
  task automatic test_pulse_after_end();
    longint hits;
    hits = cc_pulse_after_end;
    expect_write(32'h024, 32'd40, 4'hf, RespOkay, "MOD_TIMEOUT");
    for (int run = 0; run < 6; run++) begin
      cc_begin();
      open_percent = 100;
      net_ready_percent = (run % 2 == 0) ? 100 : 60;
      cc_ready_percent = $urandom_range(50, 100);
      for (int p = 0; p < Acq; p++) begin
        cc_delay_min[p] = 30;
        cc_delay_max[p] = 44;
      end
      for (int n = 0; n < 60; n++) begin
        cc_rd.push_back(cc_window(1'b0, $urandom_range(0, Acq - 1), $urandom_range(0, 3)));
        if (n % 12 == 11) begin
          cc_wr.push_back(cc_new(32'h024, (run == 5 && n == 35) ? 0 : $urandom_range(30, 45),
                                 4'hf, $urandom_range(0, 20)));
        end else begin
          cc_wr.push_back(cc_window(1'b1, $urandom_range(0, Acq - 1), $urandom_range(0, 3)));
        end
      end
      cc_run(20000);
      cc_check();
      cc_end();
      expect_write(32'h024, 32'd40, 4'hf, RespOkay, "MOD_TIMEOUT");
    end
    $display("tb_crn_regs: %0d timeout pulses met an access already ended by its response",
             cc_pulse_after_end - hits);
    if (cc_pulse_after_end == hits) fail("no timeout pulse met an access already ended");
    open_percent = 70;
    net_ready_percent = 70;
    cc_ready_percent = 100;
  endtask

  // mixed accesses against the models, with backpressure everywhere
  // statistics: snapshots and clears under random events, checked against the reference counts
  task automatic stats_snapshot(logic [31:0] data, logic [3:0] strb);
    snap_data  = data;
    snap_strb  = strb;
    snap_armed = 1'b1;
    expect_write(32'h078, data, strb, RespOkay, "STATS_SNAPSHOT");
    if (snap_armed) fail("snapshot write not seen by the reference");
  endtask

  task automatic stats_check(int word);
    logic [31:0] value;
    value = 32'(shadow[word]);
    expect_read(StatsBase + 32'(4 * word), value, RespOkay, stat_map[word].name);
    stat_reads++;
  endtask

  // a read whose address is taken while the snapshot write is in progress returns the new copy
  task automatic stats_snapshot_then_read(int word);
    logic [31:0] data;
    logic [ 1:0] rresp;
    logic [ 1:0] wresp;
    snap_data  = 32'h0000_003f;
    snap_strb  = 4'hf;
    snap_armed = 1'b1;
    no_delay   = 1'b1;
    fork
      lite_write(32'h078, snap_data, snap_strb, wresp);
      begin
        @(negedge clk);
        lite_read(StatsBase + 32'(4 * word), data, rresp);
      end
    join
    no_delay = 1'b0;
    if (wresp !== RespOkay || rresp !== RespOkay) fail("snapshot with a read behind it refused");
    if (ar_accept_cycle >= snap_b_cycle) fail("read behind the snapshot was not taken during it");
    if (r_valid_cycle != snap_b_cycle + 4) begin
      fail($sformatf("read behind a snapshot answered %0d cycles after BVALID",
                     r_valid_cycle - snap_b_cycle));
    end
    if (data !== 32'(shadow[word])) begin
      fail($sformatf("%s read behind a snapshot gave %h, expected %h", stat_map[word].name, data,
                     32'(shadow[word])));
    end
    stat_reads++;
  endtask

  task automatic stats_check_all();
    foreach (stat_used[i]) stats_check(stat_used[i]);
  endtask

  task automatic test_stats();
    int pick;
    int count;
    // every counter after a snapshot of every group
    stat_percent = 50;
    idle(40);
    stats_snapshot(32'h0000_003f, 4'hf);
    stats_check_all();

    // random snapshots, clears, strobes and reads while the events go on
    for (int n = 0; n < 400; n++) begin
      stat_percent = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(1, 90);
      ready_percent = $urandom_range(40, 100);
      idle($urandom_range(0, 12));
      pick = $urandom_range(0, 9);
      if (pick < 4) begin
        stats_snapshot($urandom, ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hf);
      end else if (pick < 5) begin
        // a clear followed at once by a snapshot of the same group
        logic [5:0] groups;
        groups = 6'($urandom_range(1, 63));
        stats_snapshot({23'b0, 1'b1, 2'b0, groups}, 4'hf);
        stats_snapshot({26'b0, groups}, 4'hf);
        foreach (stat_used[i]) if (groups[stat_map[stat_used[i]].group]) stats_check(stat_used[i]);
      end else if (pick < 6 && n % 2 == 0) begin
        stats_snapshot_then_read(stat_used[$urandom_range(0, stat_used.size() - 1)]);
      end else if (pick < 6) begin
        // writes to statistics registers are ignored
        int w;
        w = stat_used[$urandom_range(0, stat_used.size() - 1)];
        expect_write(StatsBase + 32'(4 * w), $urandom, 4'hf, RespOkay, stat_map[w].name);
        stats_check(w);
      end else begin
        count = $urandom_range(1, 8);
        repeat (count) stats_check(stat_used[$urandom_range(0, stat_used.size() - 1)]);
      end
    end
    ready_percent = 100;
    stats_snapshot(32'h0000_003f, 4'hf);
    stats_check_all();

    // the saturating counters stop at their top
    stat_saturate = 1'b1;
    stats_snapshot(32'h0000_013f, 4'hf);
    idle(66000);
    stats_snapshot(32'h0000_003f, 4'hf);
    stat_saturate = 1'b0;
    stat_percent = 0;
    stats_check_all();
    for (int m = 0; m < int'(Mem); m++) begin
      if (shadow[128+16*m+9] != 64'hffff) fail("memory write errors did not saturate in the model");
    end

    // a clear with nothing counted after it reads 0
    stats_snapshot(32'h0000_013f, 4'hf);
    idle(4);
    stats_snapshot(32'h0000_003f, 4'hf);
    stats_check_all();
    foreach (stat_used[i]) begin
      if (shadow[stat_used[i]] != 0) fail("reference counted with no events");
    end
  endtask

  task automatic test_mixed(int count);
    logic [31:0] rw_model[int];
    foreach (switch_regs[i]) begin
      if (switch_regs[i].access == Rw) begin
        rw_model[int'(switch_regs[i].offset)] = switch_regs[i].reset;
        expect_write(switch_regs[i].offset, switch_regs[i].reset, 4'hf, RespOkay,
                     switch_regs[i].name);
      end
    end
    rw_model[int'(32'h024)] = 32'd200;
    expect_write(32'h024, 32'd200, 4'hf, RespOkay, "MOD_TIMEOUT");
    for (int n = 0; n < count; n++) begin
      int pick;
      pick = $urandom_range(0, 9);
      ready_percent = $urandom_range(30, 100);
      net_ready_percent = $urandom_range(30, 100);
      open_percent = $urandom_range(30, 100);
      if (pick < 4) begin
        window_read($urandom_range(0, Acq - 1), $urandom_range(0, 1023), RespOkay);
      end else if (pick < 6) begin
        int p;
        int index;
        logic [31:0] value;
        p = $urandom_range(0, Acq - 1);
        index = $urandom_range(0, 1023);
        value = $urandom;
        window_write(p, index, value, 4'hf, RespOkay);
        if (mod_value(p, index) != value) fail("window write did not reach the module");
      end else begin
        int i;
        logic [31:0] value;
        i = $urandom_range(3, 8);
        if (switch_regs[i].offset == 32'h024) continue;
        value = $urandom;
        expect_write(switch_regs[i].offset, value, 4'hf, RespOkay, switch_regs[i].name);
        rw_model[int'(switch_regs[i].offset)] = value & switch_regs[i].mask;
        expect_read(switch_regs[i].offset, rw_model[int'(switch_regs[i].offset)], RespOkay,
                    switch_regs[i].name);
      end
    end
    ready_percent = 100;
    net_ready_percent = 70;
    open_percent = 70;
    foreach (rw_model[offset]) begin
      expect_write(32'(offset), switch_regs[0].reset, 4'h0, RespOkay, "no strobes");
      expect_read(32'(offset), rw_model[offset], RespOkay, "after a write without strobes");
    end
  endtask

  // reset with several module accesses outstanding and responses waiting in both orders: nothing
  // is answered after it, the module's answers that come later are dropped, every tag is free
  // and a read in the first cycle after it is taken
  task automatic test_reset_outstanding();
    int p;
    cc_begin();
    p = $urandom_range(0, Acq - 1);
    cc_delay_min[p] = 60;
    cc_delay_max[p] = 80;
    cc_ready_percent = 10;
    open_percent = 100;
    net_ready_percent = 100;
    for (int n = 0; n < 3; n++) begin
      cc_rd.push_back(cc_window(1'b0, p, 0));
      cc_rd.push_back(cc_new(32'h000, 0, 4'hf, 0));
      cc_wr.push_back(cc_window(1'b1, p, 0));
      cc_wr.push_back(cc_new(32'h018, $urandom, 4'hf, 0));
    end
    reset_at = cycle + 30;
    cc_run(400);
    if (rst_n) fail("no reset in the run");
    reg_req = '0;
    while (rst_n) @(negedge clk);
    repeat (3) @(negedge clk);
    reset_release_with_access(1'b0);
    if (cc_rsp.size() == 0) fail("no module answer left to come after the reset");
    repeat (100) begin
      @(posedge clk);
      if (reg_rsp.r_valid || reg_rsp.b_valid) fail("response after the reset to an older access");
      if (host_req_valid || mod_open || mod_close) fail("module access after the reset");
    end
    @(negedge clk);
    if (cc_rsp.size() != 0) fail("module answers still to come");
    for (int t = 0; t < int'(ModTags); t++) if (tag_busy[t]) fail("tag open after the reset");
    for (int s = 0; s < Acq; s++) if (!quiet[s]) fail("port not quiet after the reset");
    check_reset_values("after reset with accesses outstanding");
    concurrent = 1'b0;
    open_percent = 70;
    net_ready_percent = 70;
  endtask

  // reset while a module access waits for its response
  task automatic test_reset_mid_access();
    mod_mode = ModMute;
    expect_write(32'h024, 32'd0, 4'hf, RespOkay, "MOD_TIMEOUT off");
    reset_at = cycle + 40;
    window_read($urandom_range(0, Acq - 1), $urandom_range(0, 1023), RespSlverr);
    if (!aborted) fail("access finished although the module never answered");
    reg_req = '0;
    while (rst_n) @(negedge clk);
    repeat (3) @(negedge clk);
    mod_mode = ModNormal;
    reset_release_with_access(1'b0);
    check_reset_values("after reset in mid-access");
  endtask


  initial begin
    reset_at = -1;
    forever begin
      @(negedge clk);
      if (cycle == reset_at) begin
        rst_n = 1'b0;
        reset_at = -1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    build_map();
    errors = 0;
    cycle = 0;
    aborted = 1'b0;
    ready_percent = 100;
    net_ready_percent = 70;
    open_percent = 70;
    stray_percent = 0;
    mod_mode = ModNormal;
    event_enable = 1'b0;
    errlog_enable = 1'b0;
    errlog_percent = 10;
    measured_out = -1;
    measured_back = -1;
    measure = 1'b0;
    no_delay = 1'b0;
    reuse_tag = 1'b0;
    concurrent = 1'b0;
    cc_index = 0;
    cc_checked = 0;
    reopened = 0;
    cc_pops = 0;
    cc_rsp_key_now = -1;
    for (int t = 0; t < int'(ModTags); t++) begin
      cc_tag_key[t] = -1;
      cc_open_id[t] = -1;
    end
    cc_open_count = 0;
    cc_both = 0;
    last_freed = 0;
    for (int s = 0; s < Acq; s++) last_reason[s] = RejNone;
    stat_percent = 0;
    stat_saturate = 1'b0;
    owner_change = 1'b0;
    snap_b_cycle = -100;
    stat_events = 0;
    stat_snapshots = 0;
    stat_reads = 0;
    for (int t = 0; t < int'(Tags); t++) st_owner[t] = ReqBits'($urandom_range(0, Req - 1));
    // the reset falls after time 0, so that it is an edge whatever state the design starts in
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    reg_req = '0;
    errlog_valid = 1'b0;
    errlog = '0;
    drive_inputs_idle();
    apply_reset(4);

    // a read in the first cycle after reset, then every reset value
    reset_release_with_access(1'b0);
    check_reset_values("after reset");
    // the same with a write first
    apply_reset(3);
    reset_release_with_access(1'b1);

    test_access_types();
    test_unmapped();
    test_streams();
    test_control_refused();
    test_stream_done();
    test_events();
    test_errlog();
    test_windows();
    test_fence();
    test_outstanding();
    test_fence_held();
    test_pulse_after_end();
    ready_percent = 60;
    test_mixed(150);
    ready_percent = 100;
    test_reset_mid_access();
    test_reset_outstanding();
    test_stats();

    $display("tb_crn_regs: %0d module requests, %0d tags opened, %0d timeouts, %0d events",
             requests, opens, timeouts, event_pushes);
    $display("tb_crn_regs: %0d statistics events, %0d snapshots, %0d counter reads checked",
             stat_events, stat_snapshots, stat_reads);
    $display("tb_crn_regs: register block cycles in a module read: %0d out, %0d back",
             measured_out, measured_back);
    $display("tb_crn_regs: %0d responses checked with several accesses outstanding", cc_checked);
    $display("tb_crn_regs: %0d tags opened again in the cycle of their timeout", reopened);
    if (reopened == 0) fail("no tag was opened again in the cycle of its timeout");
    if (measured_out < 0) fail("module read cycles were not measured");
    if (slots_refused == 0) fail("no control write was refused for a register slot");
    if (errors != 0) $fatal(1, "tb_crn_regs: %0d errors", errors);
    $display("TEST PASSED crn_regs seed=%0d", seed);
    $finish;
  end

endmodule
