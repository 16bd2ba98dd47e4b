// read beats of requester r at the address handshakes of every memory port
function automatic longint unsigned share_ar_beats(int r);
  longint unsigned beats = 0;
  for (int m = 0; m < M; m++) beats += mem_h[m].ar_beats_by_owner[r+1];
  return beats;
endfunction

// beats the module has sent since the arm, modulo one segment
function automatic int sched_phase(int s);
  return int'((acq_h[s].tx - acq_h[s].arm_tx) % 64);
endfunction

task automatic sched_expect_no_drops(int s, string label);
  logic [31:0] gaps;
  logic [31:0] drops;
  reg_read(stream_reg(RegStrGapCount, s), gaps);
  reg_read(stream_reg(RegStrDropCount, s), drops);
  tb_check(gaps == 0 && drops == 0, $sformatf(
           "%s: stream %0d reads GAP_COUNT %0d and DROP_COUNT %0d, expected 0 and 0",
           label,
           s,
           gaps,
           drops
           ));
  $display("%s: stream %0d GAP_COUNT %0d DROP_COUNT %0d", label, s, gaps, drops);
endtask

// register stop of the streams of `mask` with their links paused, then every record checked
task automatic sched_stop_streams(int mask, string label);
  for (int s = 0; s < A; s++) if (mask[s]) stop_bulk(s);
  while (!links_quiet()) @(posedge clk);
  repeat (20) @(posedge clk);
  for (int s = 0; s < A; s++) begin
    if (!mask[s]) continue;
    reg_write(stream_reg(RegStrControl, s), 32'h2);
    crn_model_barrier(s, 0, BarSrcRegister, 0);
  end
  wait_all_done(mask, 0, 40000);
  wait_quiet();
  for (int s = 0; s < A; s++) begin
    if (!mask[s]) continue;
    check_stream_record(s, 0);
    sched_expect_no_drops(s, label);
  end
endtask

// a disabled entry takes the stopped stream off its port
task automatic sched_release(int s);
  logic [31:0] status;
  int polls = 0;
  reg_write(stream_reg(RegStrCfg, s), 32'h0);
  reg_write(stream_reg(RegStrCommit, s), 32'd1);
  do begin
    reg_read(stream_reg(RegStrCommitStatus, s), status);
    polls++;
  end while (status[0] && polls < 1000);
  tb_check(!status[0] && !status[1], $sformatf(
           "stream %0d disabled entry: COMMIT_STATUS %h after %0d polls", s, status, polls));
endtask

// beats a stream may lag and count as caught up after a stall
localparam int SchedRecovered = 24;

typedef struct {
  int phase;
  int length;
} sched_stall_t;

// peaks and recoveries of a walk, [0] for stalls of up to 450 cycles and [1] for longer ones
typedef struct {
  int failed;
  longint unsigned worst[2];
  longint unsigned slowest[2];
} sched_walk_t;

// Stalls of every channel of each memory port that carries a stream of `mask`, each started at the
// listed beat of a segment of the port's lowest stream. The ports take the stalls in turn, so each
// walks its own part of the list. A port stalls again only after 5 times the stall has passed since
// its end and all its streams have caught up. A stall that drops a beat is an error.
task automatic sched_stall_walk(string label, int mask, sched_stall_t stalls[$],
                                output sched_walk_t walk);
  int streams[M][$];
  int ports[$];
  int next[M];
  int current[M];
  int state[M];
  longint unsigned ready_at[M];
  longint unsigned deadline[M];
  longint unsigned stall_end[M];
  longint unsigned drops_before[A];
  longint unsigned gaps_before[A];
  longint unsigned peak[A];
  int finished = 0;

  for (int s = 0; s < A; s++) if (mask[s] && rings[s].used) streams[rings[s].port].push_back(s);
  for (int m = 0; m < M; m++) if (streams[m].size() > 0) ports.push_back(m);
  foreach (ports[k]) begin
    next[ports[k]] = k;
    state[ports[k]] = 0;
    ready_at[ports[k]] = cycle + longint'(k) * 37;
  end
  walk.failed  = 0;
  walk.worst   = '{0, 0};
  walk.slowest = '{0, 0};

  // per port: 0 waits to be ready, 1 waits for the phase, 2 stalls and recovers, 3 is done
  while (finished < ports.size()) begin
    @(posedge clk);
    foreach (ports[k]) begin
      int m = ports[k];
      int s0 = streams[m][0];
      bit caught_up = 1;
      for (int i = 0; i < streams[m].size(); i++)
      if (backlog[streams[m][i]] > SchedRecovered) caught_up = 0;
      case (state[m])
        0:
        if (cycle >= ready_at[m] && caught_up) begin
          if (next[m] >= stalls.size()) begin
            state[m] = 3;
            finished++;
          end else begin
            current[m] = next[m];
            next[m] += ports.size();
            deadline[m] = cycle + 400;
            state[m] = 1;
          end
        end
        1: begin
          sched_stall_t st = stalls[current[m]];
          if (sched_phase(s0) == st.phase || cycle >= deadline[m]) begin
            string line = "";
            tb_check(sched_phase(s0) == st.phase, $sformatf(
                     "%s: stream %0d did not reach phase %0d within 400 cycles",
                     label,
                     s0,
                     st.phase
                     ));
            mem_h[m].add_stall(cycle + 1, st.length);
            stall_end[m] = cycle + 1 + longint'(st.length);
            for (int i = 0; i < streams[m].size(); i++) begin
              int s = streams[m][i];
              drops_before[s] = crn_model_query(s, QDropCount);
              gaps_before[s] = crn_model_query(s, QGapCount);
              peak[s] = backlog[s];
              line = {line, $sformatf(", stream %0d at phase %0d with backlog %0d", s,
                                      sched_phase(s), backlog[s])};
            end
            $display("%s: port %0d stalls %0d cycles from cycle %0d%s", label, m, st.length,
                     cycle + 1, line);
            state[m] = 2;
          end
        end
        2: begin
          sched_stall_t st = stalls[current[m]];
          int kind = st.length <= 450 ? 0 : 1;
          for (int i = 0; i < streams[m].size(); i++) begin
            int s = streams[m][i];
            if (backlog[s] > peak[s]) peak[s] = backlog[s];
          end
          if (cycle >= stall_end[m] && caught_up) begin
            longint unsigned recovery = cycle - stall_end[m];
            for (int i = 0; i < streams[m].size(); i++) begin
              int s = streams[m][i];
              longint unsigned drops = crn_model_query(s, QDropCount) - drops_before[s];
              longint unsigned gaps = crn_model_query(s, QGapCount) - gaps_before[s];
              $display(
                  "%s: port %0d %0d-cycle stall from cycle %0d at phase %0d: stream %0d peak backlog %0d, %0d beats dropped in %0d gap records, caught up %0d cycles after its end",
                  label, m, st.length, stall_end[m] - longint'(st.length), st.phase, s, peak[s],
                  drops, gaps, recovery);
              if (drops != 0 || gaps != 0) walk.failed++;
              tb_check(drops == 0 && gaps == 0, $sformatf(
                       "%s: the %0d-cycle stall of port %0d from cycle %0d at phase %0d dropped %0d beats of stream %0d in %0d gap records",
                       label,
                       st.length,
                       m,
                       stall_end[m] - longint'(st.length),
                       st.phase,
                       drops,
                       s,
                       gaps
                       ));
              if (peak[s] > walk.worst[kind]) walk.worst[kind] = peak[s];
            end
            if (recovery > walk.slowest[kind]) walk.slowest[kind] = recovery;
            ready_at[m] = stall_end[m] + 5 * longint'(st.length);
            state[m] = 0;
          end else if (cycle > stall_end[m] + 30000) begin
            string line = "";
            for (int i = 0; i < streams[m].size(); i++)
            line = {line, $sformatf(" %0d", backlog[streams[m][i]])};
            tb_fail($sformatf("%s: port %0d streams still behind by%s beats 30000 cycles after a stall",
                              label, m, line));
            state[m] = 3;
            finished++;
          end
        end
        default: ;
      endcase
    end
  end
endtask

// Two 96 Gb/s circuits of 27 slots on every memory port, stream s on port s mod 4, and stalls of
// 450 and 585 cycles of every channel of a port started at every beat of a segment of its first
// stream.
task automatic test_stall_phase_pair();
  int step = 1;
  int first = 0;
  sched_stall_t stalls[$];
  sched_walk_t walk;
  void'($value$plusargs("phase_step=%d", step));
  void'($value$plusargs("phase_first=%d", first));
  for (int p = first; p < 64; p += step) begin
    sched_stall_t a;
    sched_stall_t b;
    a.phase  = p;
    b.phase  = p;
    a.length = (p / step) % 4 < 2 ? 450 : 585;
    b.length = a.length == 450 ? 585 : 450;
    stalls.push_back(a);
    stalls.push_back(b);
  end
  set_max_cycles(longint'(stalls.size() / M + 1) * 4200 + 60000);
  max_errors = 200;
  reset_dut();
  wait_link_credits();
  for (int s = 0; s < A; s++) begin
    crn_model_allow_gaps(s, 0);
    stream_config(s, s % M, 64'h0400_0000 + 64'h10_0000 * longint'(s), 64 * 1024, 0);
  end
  for (int s = 0; s < A; s++) begin
    stream_arm(s);
    acq_h[s].backlog_limit = 64;
    stream_start(s);
  end
  memory_mood(40, 120, 100, 1, 1);
  repeat (300) @(posedge clk);
  sched_stall_walk("stall_phase_pair", 8'hff, stalls, walk);

  sched_stop_streams(8'hff, "stall_phase_pair");
  $display(
      "stall_phase_pair: %0d stalls, %0d streams dropped beats, peak backlog %0d beats at 450 cycles and %0d at 585 cycles, caught up within %0d and %0d cycles (make test)",
      stalls.size(), walk.failed, walk.worst[0], walk.worst[1], walk.slowest[0], walk.slowest[1]);
endtask

// the host and both engines keep four reads and four writes of 16 beats queued, every one to a
// page of `port`, with reads and writes each walking a region of their own so that none waits on
// another
bit port_load_stop = 0;

function automatic longint unsigned port_load_addr(int r, int port, bit write, longint unsigned n);
  return region_of(r) + (write ? 64'h80_0000 : 0) + ((n % 512) * 4 + longint'(port)) * 4096;
endfunction

task automatic port_load(int port);
  longint unsigned reads[3] = '{0, 0, 0};
  longint unsigned writes[3] = '{0, 0, 0};
  for (int r = 0; r < 3; r++) begin
    axi_h[r].max_rd = 32;
    axi_h[r].max_wr = 32;
    axi_h[r].b_ready_pct = 100;
    axi_h[r].r_ready_pct = 100;
    axi_h[r].w_valid_pct = 100;
  end
  while (!port_load_stop) begin
    for (int r = 0; r < 3; r++) begin
      while (axi_h[r].ar_pend.size() < 4)
      axi_h[r].push_cmd(0, $urandom_range(7), port_load_addr(r, port, 0, reads[r]++), 15, 6,
                        BurstIncr);
      while (axi_h[r].aw_pend.size() < 4)
      axi_h[r].push_cmd(1, $urandom_range(7), port_load_addr(r, port, 1, writes[r]++), 15, 6,
                        BurstIncr);
    end
    @(posedge clk);
  end
endtask

// Requester beats of a memory port, reads counted at their address handshake because their
// data still returns during a stall
function automatic longint unsigned port_requester_beats(int port);
  longint unsigned beats = mem_h[port].requester_write_beats;
  for (int r = 0; r < 4; r++) beats += mem_h[port].ar_beats_by_owner[r];
  return beats;
endfunction

// One 96 Gb/s circuit of 27 slots on a memory port that the host and both engines saturate with
// reads and writes, and stalls of every channel of that port started at every beat of a segment
// (every nth with +phase_step=n). A stall lasts 1.3 us unless +stall_ns gives its length.
task automatic test_stall_req();
  int port = $urandom_range(M - 1);
  int s = port;
  int step = 1;
  int stall_ns = 1300;
  int length;
  int kind;
  sched_stall_t stalls[$];
  sched_walk_t walk;
  longint unsigned from;
  longint unsigned busy0;
  longint unsigned requester0;
  longint unsigned stall0;
  longint unsigned busy;
  longint unsigned requester;
  longint unsigned open;
  void'($value$plusargs("phase_step=%d", step));
  void'($value$plusargs("stall_ns=%d", stall_ns));
  // 450 cycles a microsecond
  length = stall_ns * 9 / 20;
  kind = length <= 450 ? 0 : 1;
  for (int p = 0; p < 64; p += step) begin
    sched_stall_t st;
    st.phase  = p;
    st.length = length;
    stalls.push_back(st);
  end
  set_max_cycles(longint'(stalls.size()) * longint'(6 * length + 2000) + 60000);
  max_errors = 200;
  reset_dut();
  wait_link_credits();
  crn_model_allow_gaps(s, 0);
  stream_config(s, port, 64'h0600_0000, 64 * 1024, 0);
  stream_arm(s);
  acq_h[s].backlog_limit = 64;
  stream_start(s);
  memory_mood(40, 120, 100, 1, 1);
  port_load_stop = 0;
  fork
    port_load(port);
  join_none
  repeat (2000) @(posedge clk);

  // stalls under load
  from = cycle;
  requester0 = port_requester_beats(port);
  busy0 = mem_h[port].circuit_beats + requester0;
  stall0 = mem_h[port].stall_cycles;
  sched_stall_walk("stall_req", 1 << s, stalls, walk);
  requester = port_requester_beats(port) - requester0;
  busy = mem_h[port].circuit_beats + requester0 + requester - busy0;
  open = (cycle - from) - (mem_h[port].stall_cycles - stall0);
  $display(
      "stall_req: memory port %0d moved %0d beats in %0d unstalled cycles, %.3f per cycle, %.3f for the requesters",
      port, busy, open, real'(busy) / real'(open), real'(requester) / real'(open));
  tb_check(real'(busy) >= 0.95 * real'(open), $sformatf(
           "stall_req: memory port %0d moved %0d beats in %0d unstalled cycles, not saturated",
           port,
           busy,
           open
           ));

  port_load_stop = 1;
  sched_stop_streams(1 << s, "stall_req");
  readback_ring(s);
  $display(
      "stall_req: port %0d, %0d stalls of %0d cycles, %0d dropped beats, peak backlog %0d beats, caught up within %0d cycles (make test)",
      port, stalls.size(), length, crn_model_query(s, QDropCount), walk.worst[kind],
      walk.slowest[kind]);
endtask

// A stream alone on its memory port takes a 585-cycle stall of every channel of that port. In the
// arm case it is armed as soon as COMMIT_STATUS bit 0 reads 0 and the stall starts 1,500 to 1,650
// cycles after the arm. In the move case it is armed 200 cycles after its commit has been taken,
// moved to another port after 2,000 cycles, and the new port stalls 1,500 to 1,650 cycles after
// the hand-over. Each round uses its own stream, which is stopped, checked and disabled after it.
task automatic sched_round(int s, int from, int to, bit move, int offset, string label);
  longint unsigned base = 64'h0500_0000 + 64'h10_0000 * longint'(s);
  longint unsigned armed_at;
  longint unsigned handed_at;
  longint unsigned stall_at;
  longint unsigned peak = 0;
  crn_model_allow_gaps(s, 0);
  stream_config(s, from, base, 64 * 1024, 0);
  if (move) repeat (200) @(posedge clk);
  armed_at = cycle;
  stream_arm(s);
  acq_h[s].backlog_limit = 64;
  stream_start(s);
  handed_at = armed_at;
  if (move) begin
    repeat (2000) @(posedge clk);
    // returns once COMMIT_STATUS bit 0 reads 0, which is the hand-over
    stream_config(s, to, base, 64 * 1024, 0);
    handed_at = cycle;
  end
  stall_at = handed_at + longint'(offset);
  mem_h[to].add_stall(stall_at, 585);
  $display(
      "%s: stream %0d armed in cycle %0d on port %0d%s, port %0d stalls 585 cycles from cycle %0d, %0d cycles after the %s",
      label, s, armed_at, from, move ? $sformatf(", handed over to port %0d in cycle %0d", to,
                                                 handed_at) : "", to, stall_at, offset,
      move ? "hand-over" : "arm");
  while ((cycle < stall_at + 585 + 1000 || backlog[s] > SchedRecovered) &&
         cycle < stall_at + 585 + 20000) begin
    @(posedge clk);
    if (backlog[s] > peak) peak = backlog[s];
  end
  tb_check(
      backlog[s] <= SchedRecovered, $sformatf(
      "%s: stream %0d still %0d beats behind 20000 cycles after the stall", label, s, backlog[s]));
  $display("%s: stream %0d peak backlog %0d beats, %0d beats dropped in %0d gap records so far",
           label, s, peak, crn_model_query(s, QDropCount), crn_model_query(s, QGapCount));
  sched_stop_streams(1 << s, label);
  sched_release(s);
  repeat (200) @(posedge clk);
endtask

// the rounds spread their stalls evenly over the 150 cycles
function automatic int sched_offset(int round, int rounds);
  return 1500 + round * 150 / rounds + $urandom_range(150 / rounds);
endfunction

task automatic test_stall_after_commit();
  int rounds = 2 * M;
  int first = $urandom_range(M - 1);
  void'($value$plusargs("rounds=%d", rounds));
  set_max_cycles(longint'(rounds) * 8000 + 20000);
  max_errors = 200;
  reset_dut();
  wait_link_credits();
  memory_mood(40, 120, 100, 1, 1);
  for (int r = 0; r < rounds; r++) begin
    int port = (r + first) % M;
    sched_round(r % A, port, port, 0, sched_offset(r, rounds), "stall_after_commit");
  end
endtask

task automatic test_stall_after_move();
  int rounds = M;
  int first = $urandom_range(M - 1);
  void'($value$plusargs("rounds=%d", rounds));
  set_max_cycles(longint'(rounds) * 10000 + 20000);
  max_errors = 200;
  reset_dut();
  wait_link_credits();
  memory_mood(40, 120, 100, 1, 1);
  for (int r = 0; r < rounds; r++) begin
    int to = (r + first) % M;
    int from = (to + 1 + $urandom_range(M - 2)) % M;
    sched_round(r % A, from, to, 1, sched_offset(r, rounds), "stall_after_move");
  end
endtask

// Host, pe0 and pe1 at the reset WEIGHTS (4:2:1) and QUANTUM, each keeping 40 reads of 16 beats
// queued over the pages of the four memory ports in turn, with eight 96 Gb/s circuits of 27
// slots, two on every port. A requester's share of a 10,000-cycle window is its part of the read
// beats that the memory ports took at their address handshakes.
localparam int ShareQueued = 40;
longint unsigned share_next[3];

function automatic void share_feed();
  for (int r = 0; r < 3; r++) begin
    while (axi_h[r].ar_pend.size() + axi_h[r].rd_out.size() < ShareQueued) begin
      longint unsigned page = share_next[r] % 256;
      longint unsigned quarter = (share_next[r] / 256) % 4;
      axi_h[r].push_cmd(0, $urandom_range(7), region_of(r) + page * 4096 + quarter * 1024, 15, 6,
                        BurstIncr);
      share_next[r]++;
    end
  end
endfunction

task automatic share_cycles(longint unsigned count);
  repeat (count) begin
    @(posedge clk);
    share_feed();
  end
endtask

task automatic test_dwrr_read_windows();
  int windows = 3;
  int weight[3] = '{4, 2, 1};
  int weight_sum = 7;
  real worst = 0.0;
  int failed = 0;
  void'($value$plusargs("windows=%d", windows));
  set_max_cycles(longint'(windows) * 10000 + 80000);
  reset_dut();
  wait_link_credits();
  reg_expect(ra(RegWeights), 32'h0001_0204, "WEIGHTS");
  reg_expect(32'(crn_setting_addr(0)), 32'h0000_0010, "QUANTUM");
  for (int s = 0; s < A; s++) begin
    crn_model_allow_gaps(s, 0);
    stream_config(s, s % M, 64'h0600_0000 + 64'h10_0000 * longint'(s), 64 * 1024, 0);
  end
  for (int s = 0; s < A; s++) stream_arm(s);
  memory_mood(40, 120, 100, 1, 1);
  for (int r = 0; r < 3; r++) begin
    axi_h[r].max_rd = ShareQueued;
    axi_h[r].r_ready_pct = 100;
    axi_h[r].b_ready_pct = 100;
    axi_h[r].ar_valid_pct = 100;
    share_next[r] = 0;
  end
  for (int s = 0; s < A; s++) stream_start(s);
  share_cycles(1500);

  for (int w = 0; w < windows; w++) begin
    longint unsigned start[3];
    longint unsigned held[3];
    longint unsigned got[3];
    longint unsigned total = 0;
    longint unsigned circuits = dwrr_circuit_beats();
    longint unsigned leftover;
    string line;
    for (int r = 0; r < 3; r++) begin
      start[r] = share_ar_beats(r);
      held[r]  = axi_h[r].held_back;
    end
    share_cycles(10000);
    leftover = longint'(M) * 10000 - (dwrr_circuit_beats() - circuits);
    for (int r = 0; r < 3; r++) begin
      got[r]  = share_ar_beats(r) - start[r];
      held[r] = axi_h[r].held_back - held[r];
      total += got[r];
    end
    line = $sformatf(
        "dwrr_read_windows window %0d: %0d read beats, %0d beats left by the circuits",
        w,
        total,
        leftover
    );
    for (int r = 0; r < 3; r++) begin
      real   ideal = real'(weight[r]) / real'(weight_sum);
      real   share = total == 0 ? 0.0 : real'(got[r]) / real'(total);
      real   error = 100.0 * (share - ideal) / ideal;
      real   of_leftover = 100.0 * (real'(got[r]) / real'(leftover) - ideal) / ideal;
      string name = r == 0 ? "host" : r == 1 ? "pe0" : "pe1";
      line = {
        line,
        $sformatf(", %s %0d (%.2f%%, %.2f%% of the leftover)", name, got[r], error, of_leftover)
      };
      if (error > worst) worst = error;
      if (-error > worst) worst = -error;
      if (error <= -5.0 || error >= 5.0) failed++;
      tb_check(error > -5.0 && error < 5.0, $sformatf(
               "dwrr_read_windows window %0d: %s took %0d of %0d read beats, %.2f%% from its share",
               w,
               name,
               got[r],
               total,
               error
               ));
      tb_check(held[r] > 9000, $sformatf(
               "dwrr_read_windows window %0d: %s did not saturate, a read held back in %0d cycles",
               w,
               name,
               held[r]
               ));
    end
    $display("%s", line);
  end
  $display(
      "dwrr_read_windows: worst share error %.2f%% in %0d windows, %0d shares off by 5%% or more (make test)",
      worst, windows, failed);

  wait_requesters(40000);
  sched_stop_streams(8'hff, "dwrr_read_windows");
endtask

task automatic run_sched_test(string name, output bit found);
  found = 1;
  case (name)
    "stall_phase_pair":
    fork
      test_stall_phase_pair();
    join
    "stall_req":
    fork
      test_stall_req();
    join
    "stall_after_commit":
    fork
      test_stall_after_commit();
    join
    "stall_after_move":
    fork
      test_stall_after_move();
    join
    "dwrr_read_windows":
    fork
      test_dwrr_read_windows();
    join
    default: found = 0;
  endcase
endtask
