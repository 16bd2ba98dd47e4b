module crn_tb_cover #(
    parameter int unsigned A = 8,
    parameter int unsigned M = 4,
    parameter int unsigned P = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [A-1:0] acq_valid_i,
    input crn_pkg::crn_acq_side_t [A-1:0] acq_side_i,
    input logic [A-1:0] acq_ctl_valid_i,
    input crn_pkg::crn_acq_ctl_t [A-1:0] acq_ctl_i,
    input crn_pkg::crn_sub_req_t [P:0] sub_req_i,
    input crn_pkg::crn_sub_rsp_t [P:0] sub_rsp_i,
    input crn_pkg::crn_mem_req_t [M-1:0] mem_req_i,
    input crn_pkg::crn_mem_rsp_t [M-1:0] mem_rsp_i
);
  import crn_pkg::*;

  // control flit position inside a bulk packet
  int position;
  int cls;
  bit before_last;
  bit stop_split;


  covergroup cg_ctl_position;
    cp_position: coverpoint position {
      bins between_packets = {-1};
      bins first_beats[] = {[1 : 4]};
      bins middle = {[5 : 59]};
      bins last_beats[] = {[60 : 63]};
    }
    cp_class: coverpoint cls {bins classes[] = {[0 : 4]};}
    cx_position_class: cross cp_position, cp_class;
  endgroup

  covergroup cg_preempt;
    cp_before_last: coverpoint before_last {bins hit = {1};}
    cp_stop_split: coverpoint stop_split {bins hit = {1};}
  endgroup

  // requester bursts by type, size and alignment
  int burst;
  int size;
  int aligned;
  int write;

  covergroup cg_axi;
    cp_burst: coverpoint burst {bins kinds[] = {[0 : 2]};}
    cp_size: coverpoint size {bins sizes[] = {[0 : 6]};}
    cp_aligned: coverpoint aligned {bins values[] = {0, 1};}
    cp_write: coverpoint write {bins values[] = {0, 1};}
    cx_burst_size: cross cp_burst, cp_size, cp_write;
  endgroup

  // memory responses out of request order and read data interleaved across IDs
  int b_reordered;
  int r_interleaved;

  covergroup cg_mem;
    cp_b_reordered: coverpoint b_reordered {bins hit = {1};}
    cp_r_interleaved: coverpoint r_interleaved {bins hit = {1};}
  endgroup

  cg_ctl_position ctl_position_cg = new();
  cg_preempt preempt_cg = new();
  cg_axi axi_cg = new();
  cg_mem mem_cg = new();

  bit [A-1:0] open_packet;
  int beats[A];
  bit [A-1:0] ctl_inside;
  bit [A-1:0] stop_inside;
  logic [7:0] first_aw_id[M][$];
  int r_open[M];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_packet <= '0;
      ctl_inside  <= '0;
      stop_inside <= '0;
      for (int p = 0; p < A; p++) beats[p] = 0;
      for (int m = 0; m < M; m++) begin
        first_aw_id[m].delete();
        r_open[m] = -1;
      end
    end else begin
      for (int p = 0; p < A; p++) begin
        if (!acq_valid_i[p]) continue;
        if (acq_side_i[p].ctl) begin
          position = open_packet[p] ? beats[p] : -1;
          cls = int'(acq_side_i[p].cls);
          ctl_position_cg.sample();
          if (open_packet[p]) begin
            ctl_inside[p] <= 1'b1;
            if (acq_side_i[p].cls == ClsBarrier) stop_inside[p] <= 1'b1;
          end
        end else begin
          before_last = ctl_inside[p] && acq_side_i[p].last;
          stop_split  = stop_inside[p];
          if (before_last || stop_split) preempt_cg.sample();
          ctl_inside[p]  <= 1'b0;
          stop_inside[p] <= 1'b0;
          open_packet[p] <= !acq_side_i[p].last;
          beats[p] = acq_side_i[p].last ? 0 : beats[p] + 1;
        end
      end
      for (int r = 0; r <= P; r++) begin
        if (sub_req_i[r].aw_valid && sub_rsp_i[r].aw_ready) begin
          burst = int'(sub_req_i[r].aw.burst);
          size = int'(sub_req_i[r].aw.size);
          aligned = sub_req_i[r].aw.addr[5:0] == 0;
          write = 1;
          axi_cg.sample();
        end
        if (sub_req_i[r].ar_valid && sub_rsp_i[r].ar_ready) begin
          burst = int'(sub_req_i[r].ar.burst);
          size = int'(sub_req_i[r].ar.size);
          aligned = sub_req_i[r].ar.addr[5:0] == 0;
          write = 0;
          axi_cg.sample();
        end
      end
      for (int m = 0; m < M; m++) begin
        if (mem_req_i[m].aw_valid && mem_rsp_i[m].aw_ready)
          first_aw_id[m].push_back(mem_req_i[m].aw.id);
        if (mem_rsp_i[m].b_valid && mem_req_i[m].b_ready) begin
          b_reordered   = first_aw_id[m].size() > 0 && first_aw_id[m][0] != mem_rsp_i[m].b.id;
          r_interleaved = 0;
          if (b_reordered) mem_cg.sample();
          for (int i = 0; i < first_aw_id[m].size(); i++)
          if (first_aw_id[m][i] == mem_rsp_i[m].b.id) begin
            first_aw_id[m].delete(i);
            break;
          end
        end
        if (mem_rsp_i[m].r_valid && mem_req_i[m].r_ready) begin
          r_interleaved = r_open[m] >= 0 && r_open[m] != int'(mem_rsp_i[m].r.id);
          b_reordered   = 0;
          if (r_interleaved) mem_cg.sample();
          r_open[m] = mem_rsp_i[m].r.last ? -1 : int'(mem_rsp_i[m].r.id);
        end
      end
    end
  end

endmodule
