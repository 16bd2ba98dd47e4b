// memory controller
class mem_model;
  int port;


  typedef struct {
    int id;
    logic [AddrBits-1:0] addr;
    int len;
    int beat;
    int covered;
    longint unsigned ready;
    bit bad_last;
    logic [1:0] resp;
  } burst_t;

  typedef struct {
    longint unsigned start;
    longint unsigned stop;
  } window_t;

  // knobs
  int lat_min = 40;
  int lat_max = 120;
  int aw_ready_pct = 90;
  int w_ready_pct = 90;
  int ar_ready_pct = 90;
  bit reorder = 1;
  bit interleave = 1;
  int refresh_period = 0;
  int refresh_len = 100;
  int refresh_offset = 0;
  int max_reads = 64;
  int max_writes = 64;
  int drop_b_id = -1;
  int unknown_id_count = 0;
  int bad_rlast_count = 0;
  // beat whose RLAST is flipped in a burst marked bad
  int bad_rlast_beat = 0;
  bit slverr_reads = 0;
  bit slverr_writes = 0;
  int circuit_error_count = 0;
  bit circuit_error_decerr = 0;
  int spurious_b_id = 8'h7e;
  window_t stalls[$];

  // faults and device reset
  bit mute = 0;
  int read_extra = 0;
  int write_extra = 0;
  int unknown_r_count = 0;
  int spurious_r_id = 8'h5e;
  bit in_reset = 0;
  bit in_port_reset = 0;
  int port_resets = 0;
  longint unsigned reset_start = 0;
  longint unsigned reset_end = 0;
  longint unsigned last_r_done[256];
  longint unsigned last_b_done[256];
  longint unsigned filler_beats = 0;
  int reads_lost = 0;
  int writes_lost = 0;
  longint unsigned unknown_r_seen = 0;
  longint unsigned unknown_r_at = 0;
  longint unsigned unknown_b_seen = 0;
  longint unsigned unknown_b_at = 0;
  // the fence of a break at cycle t rises in t + 2 and drops every response from t + 1, so the
  // circuit write responses from then on are not shown to the model as acknowledgements
  longint unsigned acks_dropped_from = 0;

  // statistics
  longint unsigned circuit_beats = 0;
  longint unsigned circuit_errors = 0;
  longint unsigned requester_write_beats = 0;
  longint unsigned read_beats = 0;
  longint unsigned ar_beats_by_owner[4] = '{0, 0, 0, 0};
  longint unsigned stall_cycles = 0;
  int reads_outstanding = 0;
  int max_reads_outstanding = 0;
  int writes_outstanding = 0;
  longint unsigned circuit_bursts = 0;
  longint unsigned last_b_cycle = 0;
  int b_held[256];
  longint unsigned r_bursts_done = 0;
  bit log_ar = 0;
  longint unsigned ar_log_cycle[$];
  logic [AddrBits-1:0] ar_log_addr[$];

  burst_t aw_q[$];
  crn_w_t w_hold[$];
  burst_t b_q[256][$];
  burst_t r_q[256][$];
  int b_ids[$];
  int r_ids[$];
  int r_cur = -1;
  bit b_injected = 0;

  crn_mem_req_t req_q;
  crn_mem_rsp_t rsp_q;
  crn_mem_rsp_t rsp_hs;
  int since_reset = 0;

  function bit stalled();
    if (refresh_period > 0 && ((cycle + longint'(refresh_offset)) % longint'(refresh_period)) < refresh_len)
      return 1;
    foreach (stalls[i]) if (cycle >= stalls[i].start && cycle < stalls[i].stop) return 1;
    return 0;
  endfunction

  function void add_stall(longint unsigned start, longint unsigned length);
    window_t w;
    w.start = start;
    w.stop  = start + length;
    stalls.push_back(w);
  endfunction

  function bit stall_pending();
    foreach (stalls[i]) if (cycle < stalls[i].stop) return 1;
    return 0;
  endfunction

  function void check_ax(string ch, crn_mem_ax_t ax);
    int unsigned first_page = ax.addr[AddrBits-1:12];
    int unsigned last_page = (ax.addr + 40'(ax.len) * 64) >> 12;
    tb_check(!$isunknown(ax), $sformatf("mem %0d %s with unknown fields", port, ch));
    tb_check(ax.burst == BurstIncr, $sformatf("mem %0d %s burst type %0d", port, ch, ax.burst));
    tb_check(ax.size == 3'd6, $sformatf("mem %0d %s size %0d", port, ch, ax.size));
    tb_check(ax.len < MaxBurstBeats, $sformatf("mem %0d %s len %0d", port, ch, ax.len));
    tb_check(ax.addr[5:0] == 0, $sformatf(
             "mem %0d %s address %h not beat aligned", port, ch, ax.addr));
    tb_check(
        ax.cache == 4'b0010 && ax.lock == 0 && ax.prot == 0 && ax.qos == 0, $sformatf(
        "mem %0d %s cache %b lock %b prot %b qos %b", port, ch, ax.cache, ax.lock, ax.prot, ax.qos
        ));
    tb_check(first_page == last_page, $sformatf(
             "mem %0d %s at %h len %0d crosses 4 KiB", port, ch, ax.addr, ax.len));
    tb_check(ax.addr[AddrBits-1:LocalAddrBits] == 0, $sformatf(
             "mem %0d %s address %h beyond the port", port, ch, ax.addr));
  endfunction

  function int pick(ref int ids[$], ref burst_t q[256][$], input bit random_pick, input int skip);
    int ready[$];
    longint unsigned best = '1;
    int best_id = -1;
    foreach (ids[i]) begin
      int id = ids[i];
      if (id == skip || q[id].size() == 0 || q[id][0].ready > cycle) continue;
      ready.push_back(id);
      if (q[id][0].ready < best) begin
        best = q[id][0].ready;
        best_id = id;
      end
    end
    if (ready.size() == 0) return -1;
    if (random_pick) return ready[$urandom_range(ready.size()-1)];
    return best_id;
  endfunction

  function void drop_id(ref int ids[$], input int id);
    foreach (ids[i])
    if (ids[i] == id) begin
      ids.delete(i);
      return;
    end
  endfunction

  // bytes without a strobe are free to change
  function bit same_w(crn_w_t a, crn_w_t b);
    if (a.last !== b.last || a.strb !== b.strb) return 0;
    for (int i = 0; i < StrbBits; i++) if (a.strb[i] && a.data[8*i+:8] !== b.data[8*i+:8]) return 0;
    return 1;
  endfunction

  function bit strobed_known(crn_w_t w);
    for (int i = 0; i < StrbBits; i++) if (w.strb[i] && $isunknown(w.data[8*i+:8])) return 0;
    return 1;
  endfunction

  // requester regions sit 1 GiB apart in port-local addresses
  function int owner_of(logic [AddrBits-1:0] addr);
    return int'(addr[31:30]);
  endfunction

  function logic [1:0] page_resp(logic [AddrBits-1:0] addr);
    longint unsigned page = longint'(crn_ref_global(port, longint'(addr))) >> 12;
    return mem_error_pages.exists(page) ? mem_error_pages[page] : RespOkay;
  endfunction

  function longint unsigned latency();
    return cycle + longint'($urandom_range(lat_max, lat_min));
  endfunction

  function new(int index);
    port = index;
  endfunction

  function void reset();
    acks_dropped_from = 0;
    rsp_q = '0;
    rsp_hs = '0;
    req_q = '0;
    since_reset = 0;
    aw_q.delete();
    w_hold.delete();
    foreach (b_q[i]) b_q[i].delete();
    foreach (r_q[i]) r_q[i].delete();
    b_ids.delete();
    r_ids.delete();
    r_cur = -1;
    b_injected = 0;
    reads_outstanding = 0;
    writes_outstanding = 0;
  endfunction

  // the port reset output: every burst held is forgotten, the faults end and the contents stay
  function void device_reset(bit low);
    if (low && !in_reset) begin
      port_resets++;
      reset_start = cycle;
      for (int id = 0; id < 256; id++)
        for (int k = 0; k < r_q[id].size(); k++) reads_by_owner[owner_of(r_q[id][k].addr)]--;
      reads_lost += reads_outstanding;
      writes_lost += writes_outstanding;
      reset();
      mute = 0;
      unknown_r_count = 0;
      unknown_id_count = 0;
      bad_rlast_count = 0;
      drop_b_id = -1;
    end
    if (!low && in_reset) reset_end = cycle;
    in_reset = low;
    in_port_reset = low;
  endfunction

  function void step(input crn_mem_req_t req_i, output crn_mem_rsp_t rsp_o);
    crn_mem_rsp_t next;
    bit stall = stalled();
    if (stall) stall_cycles++;
    next = rsp_q;

    // the bridge never holds back responses
    if (since_reset > 0)
      tb_check(req_i.r_ready && req_i.b_ready, $sformatf(
               "mem %0d RREADY %b BREADY %b", port, req_i.r_ready, req_i.b_ready));

    // manager must hold valid and payload until ready
    if (req_q.aw_valid && !rsp_hs.aw_ready)
      tb_check(req_i.aw_valid && req_i.aw === req_q.aw, $sformatf(
               "mem %0d AW changed before ready", port));
    if (req_q.w_valid && !rsp_hs.w_ready)
      tb_check(req_i.w_valid && same_w(req_i.w, req_q.w), $sformatf(
               "mem %0d W changed before ready: valid %0d, last %0d to %0d, strobes %h to %h, data %h to %h",
               port,
               req_i.w_valid,
               req_q.w.last,
               req_i.w.last,
               req_q.w.strb,
               req_i.w.strb,
               req_q.w.data[63:0],
               req_i.w.data[63:0]
               ));
    if (req_q.ar_valid && !rsp_hs.ar_ready)
      tb_check(req_i.ar_valid && req_i.ar === req_q.ar, $sformatf(
               "mem %0d AR changed before ready", port));

    // write address
    if (req_i.aw_valid && rsp_q.aw_ready) begin
      burst_t b;
      check_ax("AW", req_i.aw);
      b.id = req_i.aw.id;
      b.addr = req_i.aw.addr;
      b.len = req_i.aw.len;
      b.beat = 0;
      b.covered = 0;
      b.ready = 0;
      b.bad_last = 0;
      b.resp = req_i.aw.id[7] ? RespOkay : page_resp(req_i.aw.addr);
      aw_q.push_back(b);
      writes_outstanding++;
      if (contain_track && !req_i.aw.id[7])
        for (int k = 0; k <= b.len; k++)
        crn_contain_mem_req(port, longint'(b.addr >> 6) + k, longint'(cycle));
      if (req_i.aw.id[7]) circuit_bursts++;
    end

    // write data, which may come before its address
    if (req_i.w_valid && rsp_q.w_ready) w_hold.push_back(req_i.w);
    while (aw_q.size() > 0 && w_hold.size() > 0) begin
      crn_w_t w = w_hold.pop_front();
      logic [AddrBits-1:0] addr = {aw_q[0].addr[AddrBits-1:6], 6'b0} + AddrBits'(aw_q[0].beat) * 64;
      int covered = 0;
      tb_check(strobed_known(w) && !$isunknown(w.strb) && !$isunknown(w.last), $sformatf(
               "mem %0d W beat with unknown strobes or strobed data", port));
      // a beat with no strobe writes nothing, such as a filler that finishes a burst in a fence
      if (aw_q[0].id >= 128 && w.strb == '0) begin
        filler_beats++;
      end else if (aw_q[0].id >= 128) begin
        if (crn_model_circuit_write(port, aw_q[0].id, longint'(addr), w.data, w.strb, covered) != 0)
          tb_fail($sformatf("mem %0d: %s", port, crn_model_error()));
        aw_q[0].covered += covered;
        circuit_beats++;
      end else begin
        if (crn_model_requester_write(port, longint'(addr)) != 0)
          tb_fail($sformatf("mem %0d: %s", port, crn_model_error()));
        requester_write_beats++;
        beats_by_owner[owner_of(addr)]++;
      end
      if (aw_q[0].resp == RespOkay) crn_mem_write(port, longint'(addr >> 6), w.data, w.strb);
      tb_check(w.last == (aw_q[0].beat == aw_q[0].len), $sformatf(
               "mem %0d WLAST %0d on beat %0d of %0d", port, w.last, aw_q[0].beat, aw_q[0].len + 1
               ));
      aw_q[0].beat++;
      if (aw_q[0].beat > aw_q[0].len) begin
        burst_t b = aw_q.pop_front();
        b.ready = latency() + (b.id < 128 ? longint'(write_extra) : 0);
        if (b_q[b.id].size() == 0) b_ids.push_back(b.id);
        b_q[b.id].push_back(b);
      end
    end

    // read address
    if (req_i.ar_valid && rsp_q.ar_ready) begin
      burst_t b;
      check_ax("AR", req_i.ar);
      tb_check(!req_i.ar.id[7], $sformatf("mem %0d read with circuit ID %h", port, req_i.ar.id));
      b.id = req_i.ar.id;
      b.addr = req_i.ar.addr;
      b.len = req_i.ar.len;
      b.beat = 0;
      b.covered = 0;
      b.ready = latency() + longint'(read_extra);
      b.bad_last = 0;
      b.resp = page_resp(req_i.ar.addr);
      if (bad_rlast_count > 0) begin
        b.bad_last = 1;
        bad_rlast_count--;
      end
      if (r_q[b.id].size() == 0) r_ids.push_back(b.id);
      r_q[b.id].push_back(b);
      reads_outstanding++;
      if (contain_track)
        for (int k = 0; k <= b.len; k++)
        crn_contain_mem_req(port, longint'(b.addr >> 6) + k, longint'(cycle));
      reads_by_owner[owner_of(b.addr)]++;
      ar_beats_by_owner[owner_of(b.addr)] += longint'(b.len) + 1;
      if (log_ar) begin
        ar_log_cycle.push_back(cycle);
        ar_log_addr.push_back(b.addr);
      end
      if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
    end

    // write response
    if (rsp_q.b_valid && req_i.b_ready) begin
      int id = rsp_q.b.id;
      next.b_valid = 1'b0;
      if (b_injected) begin
        b_injected = 0;
        unknown_b_seen++;
        unknown_b_at = cycle;
        if (acks_dropped_from == 0) acks_dropped_from = cycle + 1;
      end else if (b_q[id].size() > 0) begin
        burst_t b = b_q[id].pop_front();
        bit acked = id >= 128 && !(acks_dropped_from != 0 && cycle >= acks_dropped_from);
        if (b_q[id].size() == 0) drop_id(b_ids, id);
        if (acked && rsp_q.b.resp != RespOkay) crn_model_circuit_error(port, id & 7);
        if (acked) crn_model_circuit_ack(port, id & 7, b.covered);
        if (contain_track && acked) crn_contain_ack_note(port, id & 7, longint'(cycle));
        if (contain_track && id < 128)
          for (int k = 0; k <= b.len; k++)
          crn_contain_mem_done(port, longint'(b.addr >> 6) + k, longint'(cycle));
        writes_outstanding--;
        last_b_cycle = cycle;
        last_b_done[id] = cycle;
      end
    end
    // an injected response comes even in a stall
    if (!next.b_valid && unknown_id_count > 0) begin
      next.b_valid = 1'b1;
      next.b.id = MemIdBits'(spurious_b_id);
      next.b.resp = RespOkay;
      unknown_id_count--;
      b_injected = 1;
    end else if (!next.b_valid && !stall && !mute) begin
      int id = pick(b_ids, b_q, reorder, drop_b_id);
      if (id >= 0) begin
        next.b_valid = 1'b1;
        next.b.id = MemIdBits'(id);
        next.b.resp = slverr_writes && id < 128 ? RespSlverr : b_q[id][0].resp;
        if (id >= 128 && circuit_error_count > 0) begin
          next.b.resp = circuit_error_decerr ? RespDecerr : RespSlverr;
          circuit_error_count--;
          circuit_errors++;
        end
      end
    end
    if (drop_b_id >= 0) b_held[drop_b_id] = b_q[drop_b_id].size();

    // read data
    if (rsp_q.r_valid && req_i.r_ready) begin
      int id = rsp_q.r.id;
      next.r_valid = 1'b0;
      // an injected beat of an unknown ID completes nothing
      if (r_q[id].size() == 0) begin
        unknown_r_seen++;
        unknown_r_at = cycle;
        if (acks_dropped_from == 0) acks_dropped_from = cycle + 1;
      end else begin
        read_beats++;
        beats_by_owner[owner_of(r_q[id][0].addr)]++;
        if (contain_track)
          crn_contain_mem_done(port, longint'(r_q[id][0].addr >> 6) + r_q[id][0].beat,
                               longint'(cycle));
        r_q[id][0].beat++;
        if (r_q[id][0].beat > r_q[id][0].len) begin
          reads_by_owner[owner_of(r_q[id][0].addr)]--;
          void'(r_q[id].pop_front());
          if (r_q[id].size() == 0) drop_id(r_ids, id);
          reads_outstanding--;
          r_bursts_done++;
          r_cur = -1;
          last_r_done[id] = cycle;
        end
      end
    end
    if (!next.r_valid && unknown_r_count > 0) begin
      next.r_valid = 1'b1;
      next.r.id = MemIdBits'(spurious_r_id);
      next.r.data = '0;
      next.r.resp = RespOkay;
      next.r.last = 1'b1;
      unknown_r_count--;
    end
    if (!next.r_valid && !stall && !mute) begin
      int id = (r_cur >= 0 && !interleave) ? r_cur : pick(r_ids, r_q, reorder, -1);
      if (id >= 0) begin
        logic [511:0] data;
        burst_t b = r_q[id][0];
        crn_mem_read(port, longint'((b.addr >> 6) + 40'(b.beat)), data);
        next.r_valid = 1'b1;
        next.r.id = MemIdBits'(id);
        next.r.data = data;
        next.r.resp = slverr_reads ? RespSlverr : b.resp;
        next.r.last = (b.beat == b.len) ^ (b.bad_last && b.beat == bad_rlast_beat);
        r_cur = id;
      end
    end

    // ready for the next cycle
    next.aw_ready = !stall && writes_outstanding < max_writes &&
        ($urandom_range(99) < aw_ready_pct);
    next.w_ready = !stall && w_hold.size() < 32 && ($urandom_range(99) < w_ready_pct);
    next.ar_ready = !stall && reads_outstanding < max_reads && ($urandom_range(99) < ar_ready_pct);
    rsp_hs = rsp_q;
    rsp_q = next;
    req_q = req_i;
    if (since_reset < 2) since_reset++;
    rsp_o = next;
  endfunction

endclass
