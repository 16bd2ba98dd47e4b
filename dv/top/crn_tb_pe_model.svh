// processing engine
import "DPI-C" function string crn_model_pe_error();
import "DPI-C" function void crn_model_pe_copy(
  input int s,
  input int pe,
  input longint start
);
import "DPI-C" function int crn_model_pe_flit(
  input int pe,
  input int s,
  input bit [511:0] data,
  input int first,
  input int last,
  input int aborted
);
import "DPI-C" function int crn_model_pe_gap(
  input int pe,
  input int s,
  input longint payload,
  input int tag
);
import "DPI-C" function int crn_model_pe_final(input int s);
import "DPI-C" function void crn_model_pe_teardown(
  input int s,
  input int pe
);
import "DPI-C" function longint crn_model_pe_query(
  input int s,
  input int what
);

localparam int PqDelivered = 0;
localparam int PqUndelivered = 1;
localparam int PqGapEvents = 2;
localparam int PqAborts = 3;
localparam int PqNext = 4;
localparam int PqStart = 5;
localparam int PqMemDropped = 6;
localparam int PqPackets = 7;
localparam int PqShortPackets = 8;
localparam int PqAbortedBeats = 9;
localparam int PqTorn = 10;

class pe_engine;
  int port;

  localparam int MaxCredits = 16;
  localparam int MaxPacket = 16;

  typedef struct {
    longint unsigned at;
    int stream;
    longint unsigned tx;
    bit first;
    bit last;
    bit abort;
  } beat_rec_t;

  typedef struct {
    longint unsigned at;
    logic [63:0] msg;
    int position;
  } ctl_rec_t;

  // knobs: credits advertised per lane (more than 16 is a deliberate fault), lanes held back, and
  // the rate at which the engine frees bulk entries
  bit withhold = 1;
  bit withhold_bulk = 0;
  bit withhold_ctl = 0;
  int bulk_credits = MaxCredits;
  int ctl_credits = MaxCredits;
  int drain_num = 1;
  int drain_den = 1;
  bit stall = 0;
  int delay_min = 0;
  int delay_max = 0;
  bit check_events = 1;

  // state seen by tests
  int bulk_left = 0;
  int ctl_left = 0;
  int bulk_held = 0;
  int ctl_held = 0;
  longint unsigned flits = 0;
  longint unsigned bulk_beats = 0;
  longint unsigned ctl_flits = 0;
  longint unsigned beats_of[8];
  longint unsigned events_of[8];
  longint unsigned gap_events = 0;
  longint unsigned events = 0;
  crn_ctl_msg_t event_msgs[$];
  longint unsigned aborts = 0;
  longint unsigned beats = 0;
  longint last_tx[8] = '{default: -1};
  longint stream_beats[8] = '{default: 0};
  longint unsigned order_errors = 0;
  beat_rec_t beat_log[$];
  ctl_rec_t ctl_log[$];
  int preempt_at[MaxPacket];
  int preempt_last = 0;
  int short_split = 0;
  bit pkt_preempted = 0;
  longint unsigned idle_between[8];
  longint unsigned last_bulk_at = 0;
  int port_ups = 0;
  longint unsigned port_up_at = 0;

  // private state
  longint unsigned bulk_pulses[$];
  longint unsigned ctl_pulses[$];
  int bulk_fifo = 0;
  int ctl_fifo = 0;
  longint unsigned bulk_due[$];
  longint unsigned ctl_due[$];
  int acc = 0;
  bit in_pkt = 0;
  int pkt_stream = 0;
  int pkt_beats = 0;

  function new(int p);
    port = p;
  endfunction

  function void reset();
    bulk_left = bulk_credits;
    ctl_left = ctl_credits;
    bulk_held = 0;
    ctl_held = 0;
    bulk_pulses.delete();
    ctl_pulses.delete();
    bulk_fifo = 0;
    ctl_fifo = 0;
    bulk_due.delete();
    ctl_due.delete();
    acc = 0;
    in_pkt = 0;
    pkt_beats = 0;
  endfunction

  function void fail(string msg);
    tb_fail($sformatf("pe%0d: %s", port, msg));
  endfunction

  // a pulse driven after this step is on the link in the next cycle and can carry a flit two cycles
  // after that, which this model samples three steps on
  function void take_credit(ref longint unsigned pulses[$], input string lane);
    if (pulses.size() == 0) begin
      fail($sformatf("%s flit without a credit", lane));
      return;
    end
    if (pulses[0] + 3 > cycle)
      fail($sformatf("%s flit %0d cycles after the pulse of its credit, before the credit can be used",
                     lane, cycle - pulses[0] - 1));
    void'(pulses.pop_front());
  endfunction

  function longint unsigned credit_delay();
    return longint'($urandom_range(delay_max, delay_min));
  endfunction

  // every message to an engine: events of the modules in order per source, gap events checked by the model
  function void take_message(logic [63:0] word);
    crn_ctl_msg_t m = word;
    ctl_rec_t r;
    r.at = cycle;
    r.msg = word;
    r.position = in_pkt ? pkt_beats : -1;
    ctl_log.push_back(r);
    if (in_pkt && pkt_beats < MaxPacket) preempt_at[pkt_beats]++;
    if (in_pkt) pkt_preempted = 1;
    checks++;
    if (m.dst != NodeBits'(NodePe0 + port)) begin
      fail($sformatf("message %016h for node %0d", word, m.dst));
      return;
    end
    case (m.opcode)
      OpEvent: begin
        if (m.src >= 8) begin
          fail($sformatf("event %016h from node %0d, which is no module", word, m.src));
          return;
        end
        events++;
        event_msgs.push_back(m);
        if (!check_events) return;
        if (acq_h[m.src].event_sent[1+port].size() <= events_of[m.src]) begin
          fail($sformatf("event %016h from module %0d, which sent only %0d to this engine", word, m.src,
                         acq_h[m.src].event_sent[1+port].size()));
          return;
        end
        if (word != acq_h[m.src].event_sent[1+port][events_of[m.src]])
          fail($sformatf("event %016h from module %0d, expected %016h next", word, m.src,
                         acq_h[m.src].event_sent[1+port][events_of[m.src]]));
        events_of[m.src]++;
      end
      OpGapEvent: begin
        gap_events++;
        if (m.src >= 8) fail($sformatf("gap event %016h for stream %0d", word, m.src));
        else if (crn_model_pe_gap(port, m.src, longint'(m.payload), m.tag) != 0)
          tb_fail(crn_model_pe_error());
      end
      OpPortUp: begin
        if (m.src != NodeBits'(NodeContain) || m.tag != 0 || m.payload != 0)
          fail($sformatf("OpPortUp %016h, expected source %0d, tag 0 and payload 0", word, NodeContain));
        port_ups++;
        port_up_at = cycle;
      end
      default: fail($sformatf("unexpected message %s %016h", opcode_name(m.opcode), word));
    endcase
  endfunction

  // a bulk flit: packet framing on the sideband, the beat and its place by the model
  function void take_beat(logic [511:0] data, crn_pe_side_t side);
    beat_rec_t r;
    checks++;
    if (side.abort) begin
      if (!in_pkt) fail($sformatf("abort flit of stream %0d outside a packet", side.stream));
      else if (side.stream != pkt_stream)
        fail($sformatf("abort flit of stream %0d inside the packet of stream %0d", side.stream, pkt_stream));
      if (side.first || !side.last)
        fail($sformatf("abort flit with first %0d last %0d", side.first, side.last));
      if (data != '0) fail($sformatf("abort flit of stream %0d with data bits set", side.stream));
    end else begin
      if (!in_pkt && !side.first)
        fail($sformatf("bulk beat of stream %0d without first outside a packet", side.stream));
      if (in_pkt && side.first)
        fail($sformatf("bulk beat with first inside the packet of stream %0d", pkt_stream));
      if (in_pkt && !side.first && side.stream != pkt_stream)
        fail($sformatf("bulk beat of stream %0d inside the packet of stream %0d", side.stream, pkt_stream));
    end
    if (side.first && bulk_beats > 1) begin
      longint unsigned idle = cycle - last_bulk_at - 1;
      idle_between[idle > 7 ? 7 : idle]++;
    end
    last_bulk_at = cycle;
    if (side.first) begin
      pkt_preempted = 0;
      in_pkt = 1;
      pkt_stream = side.stream;
      pkt_beats = 0;
    end
    if (!side.abort) begin
      pkt_beats++;
      beats_of[side.stream]++;
    end else begin
      aborts++;
    end
    r.at = cycle;
    r.stream = side.stream;
    r.tx = data[63:0];
    r.first = side.first;
    r.last = side.last;
    r.abort = side.abort;
    beat_log.push_back(r);
    if (crn_model_pe_flit(port, side.stream, data, side.first, side.last, side.abort) != 0) begin
      order_errors++;
      tb_fail(crn_model_pe_error());
    end
    if (side.last && !side.abort) begin
      if (pkt_beats < MaxPacket && pkt_preempted) short_split++;
      beats += pkt_beats;
      stream_beats[side.stream] += pkt_beats;
      last_tx[side.stream] = longint'(data[63:0]);
    end
    if (side.last) begin
      if (!side.abort && pkt_beats >= 2 && ctl_log.size() > 0 && ctl_log[$].position == pkt_beats - 1 &&
          ctl_log[$].at > beat_log[$-1].at)
        preempt_last++;
      in_pkt = 0;
      pkt_beats = 0;
    end
  endfunction

  function void step(input logic valid, input logic [511:0] data, input crn_pe_side_t side,
                     output crn_pe_credit_t credit);
    credit = '0;

    // flit of this cycle, always against a credit the switch holds
    if (valid) begin
      flits++;
      if (side.ctl) begin
        ctl_flits++;
        take_credit(ctl_pulses, "control");
        ctl_held = ctl_pulses.size();
        if (!side.first || !side.last || side.abort || side.stream != 0 || data[511:64] != '0)
          fail($sformatf("control flit with first %0d last %0d abort %0d stream %0d, data %0s",
                         side.first, side.last, side.abort, side.stream,
                         data[511:64] != '0 ? "above bit 63 set" : "clear above bit 63"));
        ctl_fifo++;
        take_message(data[63:0]);
      end else begin
        bulk_beats++;
        take_credit(bulk_pulses, "bulk");
        bulk_held = bulk_pulses.size();
        bulk_fifo++;
        take_beat(data, side);
      end
    end

    // entries freed by the engine, the control lane at once
    if (ctl_fifo > 0) begin
      ctl_fifo--;
      ctl_due.push_back(cycle + credit_delay());
    end
    acc += drain_num;
    if (acc > 4 * drain_den) acc = 4 * drain_den;
    if (!stall && bulk_fifo > 0 && acc >= drain_den) begin
      acc -= drain_den;
      bulk_fifo--;
      bulk_due.push_back(cycle + credit_delay());
    end
    while (bulk_due.size() > 0 && bulk_due[0] <= cycle) begin
      void'(bulk_due.pop_front());
      bulk_left++;
    end
    while (ctl_due.size() > 0 && ctl_due[0] <= cycle) begin
      void'(ctl_due.pop_front());
      ctl_left++;
    end

    // one credit pulse per lane and cycle
    if (!withhold && !withhold_bulk && bulk_left > 0) begin
      credit.bulk = 1'b1;
      bulk_left--;
      bulk_pulses.push_back(cycle);
    end
    if (!withhold && !withhold_ctl && ctl_left > 0) begin
      credit.ctl = 1'b1;
      ctl_left--;
      ctl_pulses.push_back(cycle);
    end
    bulk_held = bulk_pulses.size();
    ctl_held = ctl_pulses.size();
    if (bulk_credits <= MaxCredits && bulk_held + bulk_fifo > MaxCredits)
      fail($sformatf("engine model holds %0d bulk entries and credits", bulk_held + bulk_fifo));
    if (ctl_credits <= MaxCredits && ctl_held + ctl_fifo > MaxCredits)
      fail($sformatf("engine model holds %0d control entries and credits", ctl_held + ctl_fifo));
  endfunction

  // events from modules still owed to this engine
  function int events_owed();
    int n = 0;
    for (int p = 0; p < 8; p++) n += acq_h[p].event_sent[1+port].size() - int'(events_of[p]);
    return n;
  endfunction

  function bit idle();
    return !in_pkt && bulk_fifo == 0 && ctl_fifo == 0;
  endfunction

endclass
