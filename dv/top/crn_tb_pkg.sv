package crn_tb_pkg;

  import crn_pkg::*;

  // reference model over dpi
  import "DPI-C" function void crn_model_init(input int seed);
  import "DPI-C" function string crn_model_error();
  import "DPI-C" function void crn_model_beat_data(
    input int stream,
    input longint tx,
    output bit [511:0] data
  );
  import "DPI-C" function int crn_model_beat_decode(
    input bit [511:0] data,
    output int stream,
    output longint tx
  );
  import "DPI-C" function void crn_model_configure(
    input int s,
    input int port,
    input longint base,
    input longint size,
    input int post
  );
  import "DPI-C" function void crn_model_allow_gaps(
    input int s,
    input int allow
  );
  import "DPI-C" function void crn_model_expect_error(
    input int s,
    input int on
  );
  import "DPI-C" function void crn_model_reset();
  import "DPI-C" function void crn_ref_stale(
    input int port,
    input longint local_addr
  );
  import "DPI-C" function void crn_model_arm(input int s);
  import "DPI-C" function int crn_model_bulk(
    input int s,
    input longint tx,
    input int mark,
    input int trig_num
  );
  import "DPI-C" function void crn_model_barrier(
    input int s,
    input int flush,
    input int source,
    input int tag
  );
  import "DPI-C" function void crn_model_trigger(
    input int s,
    input int n,
    input longint ts
  );
  import "DPI-C" function int crn_model_circuit_write(
    input int port,
    input int id,
    input longint addr,
    input bit [511:0] data,
    input bit [63:0] strb,
    output int covered
  );
  import "DPI-C" function void crn_model_circuit_ack(
    input int port,
    input int s,
    input int covered
  );
  import "DPI-C" function void crn_model_circuit_error(
    input int port,
    input int s
  );
  import "DPI-C" function int crn_model_completion(
    input int s,
    input int flush,
    input int tag,
    input int error,
    input int path
  );
  import "DPI-C" function longint crn_model_pending_covered(
    input int s,
    input int path
  );
  import "DPI-C" function longint crn_model_query(
    input int s,
    input int what
  );
  import "DPI-C" function void crn_mem_write(
    input int port,
    input longint line,
    input bit [511:0] data,
    input bit [63:0] strb
  );
  import "DPI-C" function void crn_mem_read(
    input int port,
    input longint line,
    output bit [511:0] data
  );
  import "DPI-C" function int crn_model_requester_write(
    input int port,
    input longint addr
  );
  import "DPI-C" function int crn_ref_port(input longint gaddr);
  import "DPI-C" function longint crn_ref_local(input longint gaddr);
  import "DPI-C" function longint crn_ref_global(
    input int port,
    input longint local_addr
  );
  import "DPI-C" function void crn_ref_write(
    input longint gaddr,
    input bit [511:0] data,
    input bit [63:0] strb
  );
  import "DPI-C" function void crn_ref_read(
    input longint gaddr,
    output bit [511:0] data,
    output bit [63:0] known
  );
  import "DPI-C" function int crn_model_modreg_init(
    input int port,
    input int index
  );
  import "DPI-C" function longint crn_model_hash(
    input longint a,
    input longint b
  );
  import "DPI-C" function int crn_reg_addr(
    input int code,
    input int index
  );
  import "DPI-C" function int crn_setting_addr(input int code);
  import "DPI-C" function int crn_stats_addr(
    input int group,
    input int unit_index,
    input int word
  );

  // containment model
  import "DPI-C" function void crn_contain_init(input int length);
  import "DPI-C" function void crn_contain_set_length(input int length);
  import "DPI-C" function string crn_contain_error();
  import "DPI-C" function void crn_contain_break(
    input int port,
    input int cause,
    input int detail,
    input longint cycle
  );
  import "DPI-C" function int crn_contain_break_logged(
    input int port,
    input int cause,
    input int detail,
    input longint cycle,
    input longint earliest,
    input longint latest
  );
  import "DPI-C" function void crn_contain_mem_done(
    input int port,
    input longint line,
    input longint cycle
  );
  import "DPI-C" function void crn_contain_mem_req(
    input int port,
    input longint line,
    input longint cycle
  );
  import "DPI-C" function int crn_contain_expect(
    input int requester,
    input int write,
    input longint burst_lo,
    input longint burst_hi,
    input longint lo,
    input longint hi,
    input longint accepted,
    input longint now
  );
  import "DPI-C" function void crn_contain_ack_note(
    input int port,
    input int s,
    input longint cycle
  );
  import "DPI-C" function longint crn_contain_last_acked(
    input int port,
    input int s,
    input longint earlier
  );
  import "DPI-C" function int crn_contain_clear(
    input int port,
    input longint start,
    input longint stop
  );
  import "DPI-C" function void crn_contain_hold(input int port);
  import "DPI-C" function void crn_contain_release(
    input int port,
    input longint enabled
  );
  import "DPI-C" function int crn_contain_final();
  import "DPI-C" function int crn_contain_clears();
  import "DPI-C" function longint crn_contain_clear_end(input int port);
  import "DPI-C" function longint crn_contain_fence_from(input int port);
  import "DPI-C" function int crn_contain_clear_port(input int index);
  import "DPI-C" function int crn_contain_clear_held(input int index);
  import "DPI-C" function longint crn_contain_clear_fence(input int index);
  import "DPI-C" function longint crn_model_gap_path(
    input int start,
    input int stop
  );
  import "DPI-C" function longint crn_model_gap_runs_long();
  import "DPI-C" function int crn_model_trig_wrap(input int s);
  import "DPI-C" function void crn_model_teardown(input int s);
  import "DPI-C" function void crn_model_stage_ring(
    input int s,
    input int m,
    input longint base,
    input longint size
  );
  import "DPI-C" function int crn_model_configure_rings(
    input int s,
    input int mask,
    input int post
  );
  import "DPI-C" function void crn_model_ring_lost(
    input int s,
    input int m
  );
  import "DPI-C" function void crn_model_change_dropped(input int s);
  import "DPI-C" function longint crn_model_disable(input int s);
  import "DPI-C" function longint crn_model_ring_query(
    input int s,
    input int m,
    input int what
  );
  import "DPI-C" function longint crn_model_ring_base(
    input int s,
    input int m,
    input longint seq
  );
  import "DPI-C" function longint crn_model_mc_cover(input int what);
  import "DPI-C" function int crn_model_beat_dropped(
    input int s,
    input longint seq
  );

  bit contain_track = 0;

  // model queries
  localparam int QAccepted = 0;
  localparam int QWritten = 1;
  localparam int QAcked = 2;
  localparam int QState = 3;
  localparam int QTrigSeen = 4;
  localparam int QTrigAddr = 5;
  localparam int QLastAddr = 6;
  localparam int QGapCount = 7;
  localparam int QDropCount = 8;
  localparam int QDiscard = 9;
  localparam int QTrigTs = 10;
  localparam int QBarriers = 11;
  localparam int QArmSeq = 12;
  localparam int QTrigSeq = 13;
  localparam int QTotalGaps = 14;
  localparam int QStaleLines = 15;
  localparam int QRingsInForce = 16;
  localparam int QRingsLost = 17;
  localparam int QRingsTrig = 18;
  localparam int QRingsLast = 19;
  localparam int QPending = 20;
  localparam int QHandOver = 21;
  localparam int QErrorFrom = 22;

  // per-ring model queries
  localparam int RqTrigAddr = 0;
  localparam int RqLastAddr = 1;
  localparam int RqWritten = 2;
  localparam int RqTrigWrap = 3;
  localparam int RqAckedAddr = 4;
  localparam int RqNext = 5;
  localparam int RqGapFirst = 6;
  localparam int RqGapEnd = 7;

  // multicast cover counts of the model
  localparam int McRingCount = 0;
  localparam int McAddedRunning = 4;
  localparam int McRemovedRunning = 5;
  localparam int McLostRunning = 6;
  localparam int McGapMulticast = 7;
  localparam int McReaderOldest = 8;
  localparam int McReaderLevel = 9;

  localparam int BarSrcModule = 0;
  localparam int BarSrcRegister = 1;
  localparam int BarSrcPostTrigger = 2;

  // register names, resolved to offsets by the c side from the software header
  typedef enum int {
    RegId = 0,
    RegVersion,
    RegPorts,
    RegMemTop,
    RegWeights,
    RegQuota,
    RegMemTimeout,
    RegModTimeout,
    RegBucket,
    RegIrqStatus,
    RegIrqEnable,
    RegErrlogCount,
    RegErrlogEntry,
    RegErrlogTime,
    RegEventCount,
    RegEventLo,
    RegEventHi,
    RegStreamDone,
    RegStrCfg,
    RegStrRingBaseLo,
    RegStrRingBaseHi,
    RegStrRingSizeLo,
    RegStrRingSizeHi,
    RegStrPostCount,
    RegStrCommit,
    RegStrCommitStatus,
    RegStrControl,
    RegStrStatus,
    RegStrTrigTsLo,
    RegStrTrigTsHi,
    RegStrTrigAddrLo,
    RegStrTrigAddrHi,
    RegStrLastAddrLo,
    RegStrLastAddrHi,
    RegStrGapCount,
    RegStrDropCount,
    RegStrAcceptedLo,
    RegStrAcceptedHi,
    RegStrDiscardCount,
    RegModWindow
  } reg_code_e;

  // check bookkeeping shared by every model of the testbench
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned max_errors = 20;
  longint unsigned cycle = 0;

  int reads_by_owner[4] = '{0, 0, 0, 0};

  // global 4 KiB pages that the memory answers with an error response, writing nothing
  logic [1:0] mem_error_pages[longint unsigned];
  longint unsigned beats_by_owner[4] = '{0, 0, 0, 0};

  function automatic void tb_fail(string msg);
    errors++;
    $display("ERROR [%0d] %s", cycle, msg);
    if (errors >= max_errors) $fatal(1, "too many errors");
  endfunction

  function automatic void tb_check(bit ok, string msg);
    checks++;
    if (!ok) tb_fail(msg);
  endfunction

  function automatic logic [NodeBits-1:0] node_acq(int p);
    return NodeBits'(p);
  endfunction

  function automatic logic [63:0] make_msg(crn_opcode_e op, int src, int dst, int tag,
                                           logic [43:0] payload);
    crn_ctl_msg_t m;
    m.opcode = op;
    m.src = NodeBits'(src);
    m.dst = NodeBits'(dst);
    m.tag = MsgTagBits'(tag);
    m.payload = payload;
    return m;
  endfunction

  function automatic crn_ctl_class_e class_of(crn_opcode_e op, int dst);
    case (op)
      OpRegReadResp, OpRegWriteResp: return ClsResp;
      OpStop, OpFlush: return ClsBarrier;
      default: begin
        if (dst == NodePe0) return ClsEventPe0;
        if (dst == NodePe1) return ClsEventPe1;
        return ClsEventHost;
      end
    endcase
  endfunction

  function automatic string opcode_name(logic [5:0] op);
    case (op)
      OpRegRead: return "RegRead";
      OpRegWrite: return "RegWrite";
      OpRegReadResp: return "RegReadResp";
      OpRegWriteResp: return "RegWriteResp";
      OpEvent: return "Event";
      OpGapEvent: return "GapEvent";
      OpStop: return "Stop";
      OpFlush: return "Flush";
      OpStopDone: return "StopDone";
      OpFlushDone: return "FlushDone";
      OpPortUp: return "PortUp";
      default: return $sformatf("op%02x", op);
    endcase
  endfunction

  `include "crn_tb_acq_model.svh"
  `include "crn_tb_mem_model.svh"
  `include "crn_tb_axi_model.svh"

acq_module acq_h[8];
  mem_model mem_h[4];
  axi_manager axi_h[3];

  `include "crn_tb_pe_model.svh"

  pe_engine pe_h[2];

endpackage
