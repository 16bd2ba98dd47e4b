module crn_contain_mem #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter type mem_req_t = crn_pkg::crn_mem_req_t,
    parameter type mem_rsp_t = crn_pkg::crn_mem_rsp_t,
    parameter int unsigned Port = 0,
    localparam int unsigned Channels = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input mem_req_t req_i,
    input mem_rsp_t rsp_i,

    output logic              [Channels-1:0] err_valid_o,
    output crn_pkg::crn_err_t [Channels-1:0] err_o,

    input logic clear_i
);

  import crn_pkg::*;

  localparam int unsigned ChanR = 0;
  localparam int unsigned ChanB = 1;
  localparam int unsigned Tags = Cfg.mem_tags;
  localparam int unsigned TagIndexBits = $clog2(Tags);
  localparam int unsigned Circuits = Cfg.acq_ports;
  localparam int unsigned CircuitIndexBits = (Circuits > 1) ? $clog2(Circuits) : 1;
  localparam int unsigned CircuitBit = MemIdBits - 1;
  localparam int unsigned LenBits = BurstLenBits;
  localparam int unsigned PendingBits = 8;
  localparam logic [PendingBits-1:0] PendingMax = '1;
  localparam logic [ErrInfoBits-1:0] DetailFlag = ErrInfoBits'(1) << MemIdBits;

  // input register, handshakes only
  logic ar_fire_q;
  logic [MemIdBits-1:0] ar_id_q;
  logic [7:0] ar_len_q;
  logic aw_fire_q;
  logic [MemIdBits-1:0] aw_id_q;
  logic r_fire_q;
  logic [MemIdBits-1:0] r_id_q;
  logic r_last_q;
  logic b_fire_q;
  logic [MemIdBits-1:0] b_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_fire_q <= 1'b0;
      ar_id_q   <= '0;
      ar_len_q  <= '0;
      aw_fire_q <= 1'b0;
      aw_id_q   <= '0;
      r_fire_q  <= 1'b0;
      r_id_q    <= '0;
      r_last_q  <= 1'b0;
      b_fire_q  <= 1'b0;
      b_id_q    <= '0;
    end else if (clear_i) begin
      ar_fire_q <= 1'b0;
      ar_id_q   <= '0;
      ar_len_q  <= '0;
      aw_fire_q <= 1'b0;
      aw_id_q   <= '0;
      r_fire_q  <= 1'b0;
      r_id_q    <= '0;
      r_last_q  <= 1'b0;
      b_fire_q  <= 1'b0;
      b_id_q    <= '0;
    end else begin
      ar_fire_q <= req_i.ar_valid && rsp_i.ar_ready;
      ar_id_q   <= req_i.ar.id;
      ar_len_q  <= req_i.ar.len;
      aw_fire_q <= req_i.aw_valid && rsp_i.aw_ready;
      aw_id_q   <= req_i.aw.id;
      r_fire_q  <= rsp_i.r_valid && req_i.r_ready;
      r_id_q    <= rsp_i.r.id;
      r_last_q  <= rsp_i.r.last;
      b_fire_q  <= rsp_i.b_valid && req_i.b_ready;
      b_id_q    <= rsp_i.b.id;
    end
  end

  // the switch's memory ID space: tags, then circuits with the top bit set
  function automatic logic is_tag(input logic [MemIdBits-1:0] id);
    is_tag = id < MemIdBits'(Tags);
  endfunction

  function automatic logic is_circuit(input logic [MemIdBits-1:0] id);
    is_circuit = id[CircuitBit] && (id[CircuitBit-1:0] < CircuitBit'(Circuits));
  endfunction

  // reads, one burst per tag
  logic [Tags-1:0] read_open_q;
  logic [Tags-1:0][LenBits-1:0] read_len_q;
  logic [Tags-1:0][LenBits-1:0] read_beat_q;
  logic [TagIndexBits-1:0] ar_tag;
  logic [TagIndexBits-1:0] r_tag;
  logic r_known;
  logic r_expect_last;
  logic r_close;

  assign ar_tag = ar_id_q[TagIndexBits-1:0];
  assign r_tag = r_id_q[TagIndexBits-1:0];
  assign r_known = is_tag(r_id_q) && read_open_q[r_tag];
  assign r_expect_last = (read_beat_q[r_tag] == read_len_q[r_tag]);
  assign r_close = r_known && (r_last_q || r_expect_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= '0;
      read_len_q  <= '0;
      read_beat_q <= '0;
    end else if (clear_i) begin
      read_open_q <= '0;
      read_len_q  <= '0;
      read_beat_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (ar_fire_q && (ar_tag == TagIndexBits'(tag))) begin
          read_open_q[tag] <= 1'b1;
          read_len_q[tag]  <= ar_len_q[LenBits-1:0];
          read_beat_q[tag] <= '0;
        end else if (r_fire_q && r_known && (r_tag == TagIndexBits'(tag))) begin
          if (r_close) begin
            read_open_q[tag] <= 1'b0;
          end else begin
            read_beat_q[tag] <= read_beat_q[tag] + 1'b1;
          end
        end
      end
    end
  end

  // writes, one burst per tag and any number per circuit
  logic [Tags-1:0] write_open_q;
  logic [Circuits-1:0][PendingBits-1:0] circuit_pending_q;
  logic [TagIndexBits-1:0] aw_tag;
  logic [TagIndexBits-1:0] b_tag;
  logic [CircuitIndexBits-1:0] aw_circuit;
  logic [CircuitIndexBits-1:0] b_circuit;
  logic b_tag_known;
  logic b_circuit_known;

  assign aw_tag = aw_id_q[TagIndexBits-1:0];
  assign b_tag = b_id_q[TagIndexBits-1:0];
  assign aw_circuit = aw_id_q[CircuitIndexBits-1:0];
  assign b_circuit = b_id_q[CircuitIndexBits-1:0];
  assign b_tag_known = is_tag(b_id_q) && write_open_q[b_tag];
  assign b_circuit_known = is_circuit(b_id_q) && (circuit_pending_q[b_circuit] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_open_q <= '0;
    end else if (clear_i) begin
      write_open_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (aw_fire_q && is_tag(aw_id_q) && (aw_tag == TagIndexBits'(tag))) begin
          write_open_q[tag] <= 1'b1;
        end else if (b_fire_q && b_tag_known && (b_tag == TagIndexBits'(tag))) begin
          write_open_q[tag] <= 1'b0;
        end
      end
    end
  end

  logic [Circuits-1:0] circuit_issued;
  logic [Circuits-1:0] circuit_answered;

  always_comb begin
    for (int unsigned circuit = 0; circuit < Circuits; circuit++) begin
      circuit_issued[circuit] = aw_fire_q && is_circuit(aw_id_q) &&
          (aw_circuit == CircuitIndexBits'(circuit));
      circuit_answered[circuit] = b_fire_q && b_circuit_known &&
          (b_circuit == CircuitIndexBits'(circuit));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      circuit_pending_q <= '0;
    end else if (clear_i) begin
      circuit_pending_q <= '0;
    end else begin
      for (int unsigned circuit = 0; circuit < Circuits; circuit++) begin
        if (circuit_issued[circuit] && !circuit_answered[circuit] &&
            (circuit_pending_q[circuit] != PendingMax)) begin
          circuit_pending_q[circuit] <= circuit_pending_q[circuit] + 1'b1;
        end else if (!circuit_issued[circuit] && circuit_answered[circuit]) begin
          circuit_pending_q[circuit] <= circuit_pending_q[circuit] - 1'b1;
        end
      end
    end
  end

  // report
  always_comb begin
    err_valid_o[ChanR] = 1'b0;
    err_o[ChanR] = '{
        cause: ErrMemUnknownId,
        port: PortIdBits'(PortMem0 + Port),
        info: ErrInfoBits'(r_id_q)
    };
    if (r_fire_q && !r_known) begin
      err_valid_o[ChanR] = 1'b1;
    end else if (r_fire_q && (r_last_q != r_expect_last)) begin
      err_valid_o[ChanR] = 1'b1;
      err_o[ChanR].cause = ErrMemBadRlast;
      err_o[ChanR].info  = ErrInfoBits'(r_id_q) | (r_last_q ? DetailFlag : '0);
    end

    err_valid_o[ChanB] = 1'b0;
    err_o[ChanB] = '{
        cause: ErrMemUnexpectedB,
        port: PortIdBits'(PortMem0 + Port),
        info: ErrInfoBits'(b_id_q)
    };
    if (b_fire_q && !is_tag(b_id_q) && !is_circuit(b_id_q)) begin
      err_valid_o[ChanB] = 1'b1;
      err_o[ChanB].cause = ErrMemUnknownId;
      err_o[ChanB].info  = ErrInfoBits'(b_id_q) | DetailFlag;
    end else if (b_fire_q && !b_tag_known && !b_circuit_known) begin
      err_valid_o[ChanB] = 1'b1;
    end
  end

  logic unused_taps;
  assign unused_taps = ^{req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst, req_i.aw.lock,
                         req_i.aw.cache, req_i.aw.prot, req_i.aw.qos, req_i.w, req_i.w_valid,
                         req_i.ar.addr, req_i.ar.size, req_i.ar.burst, req_i.ar.lock,
                         req_i.ar.cache, req_i.ar.prot, req_i.ar.qos, rsp_i.w_ready, rsp_i.b.resp,
                         rsp_i.r.data, rsp_i.r.resp, ar_len_q[7:LenBits]};

  // tags are indexed by the low ID bits
  if ((1 << TagIndexBits) != Tags) begin : gen_tags_check
    $error("crn_contain_mem needs a power of two of memory tags");
  end

`ifndef SYNTHESIS
  // what the switch itself issues
  read_id_is_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire_q |-> is_tag(ar_id_q));

  read_burst_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire_q |-> ar_len_q < 8'(MaxBurstBeats));

  one_read_per_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire_q |-> !read_open_q[ar_tag] || (r_fire_q && r_close && (r_tag == ar_tag)));

  write_id_in_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire_q |-> is_tag(
      aw_id_q
  ) || is_circuit(
      aw_id_q
  ));

  one_write_per_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire_q && is_tag(
      aw_id_q
  ) |-> !write_open_q[aw_tag] || (b_fire_q && b_tag_known && (b_tag == aw_tag)));

  circuit_pending_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire_q && is_circuit(
      aw_id_q
  ) |-> circuit_pending_q[aw_circuit] != PendingMax);

  beat_within_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire_q && r_known |-> read_beat_q[r_tag] <= read_len_q[r_tag]);
`endif

endmodule
