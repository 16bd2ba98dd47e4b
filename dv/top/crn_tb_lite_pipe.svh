// several accesses outstanding on each channel, answered in order per channel
typedef struct {
  bit write;
  logic [31:0] addr;
  logic [31:0] data;
  logic [3:0] strb;
  int after;
  longint unsigned not_before;
  longint unsigned offered;
  longint unsigned taken;
  longint unsigned started_by;
  longint unsigned answered;
  logic [31:0] rdata;
  logic [1:0] resp;
  bit done;
} pipe_access_t;

bit pipe_on = 0;
bit pipe_closing = 0;
int pipe_r_ready_pct = 100;
int pipe_b_ready_pct = 100;
pipe_access_t pipe[$];
int pipe_rd_q[$];
int pipe_wr_q[$];
int pipe_rd_wait[$];
int pipe_wr_wait[$];
int pipe_rd_cur = -1;
int pipe_wr_cur = -1;
bit pipe_aw_done = 0;
bit pipe_w_done = 0;
int pipe_most_rd = 0;
int pipe_most_wr = 0;

// an access offered once `after` has started (-1 for none) and not before cycle `not_before`
function automatic int pipe_post(bit write, logic [31:0] addr, logic [31:0] data = '0,
                                 logic [3:0] strb = 4'hf, int after = -1,
                                 longint unsigned not_before = 0);
  pipe_access_t a;
  a.write = write;
  a.addr = addr;
  a.data = data;
  a.strb = strb;
  a.after = after;
  a.not_before = not_before;
  a.offered = 0;
  a.taken = 0;
  a.started_by = 0;
  a.answered = 0;
  a.rdata = '0;
  a.resp = '0;
  a.done = 0;
  pipe.push_back(a);
  if (write) pipe_wr_q.push_back(pipe.size() - 1);
  else pipe_rd_q.push_back(pipe.size() - 1);
  return pipe.size() - 1;
endfunction

task automatic pipe_wait(int id);
  while (!pipe[id].done) @(posedge clk_i);
endtask

function automatic bit pipe_idle();
  return pipe_rd_q.size() == 0 && pipe_wr_q.size() == 0 && pipe_rd_wait.size() == 0 &&
      pipe_wr_wait.size() == 0 && pipe_rd_cur < 0 && pipe_wr_cur < 0;
endfunction

// the port passes from one access at a time to the pipelined manager and back
task automatic pipe_start();
  lock();
  // a handshake of the access before belongs to it, not to the pipelined manager
  req_o <= '0;
  @(posedge clk_i);
  pipe_on = 1;
  unlock();
endtask

task automatic pipe_stop();
  // accesses asked for from now on wait for the port to pass back
  pipe_closing = 1;
  do begin
    while (!pipe_idle()) @(posedge clk_i);
    @(posedge clk_i);
  end while (!pipe_idle());
  pipe_on = 0;
  pipe_closing = 0;
endtask

function automatic bit pipe_may_offer(int id);
  if (cycle < pipe[id].not_before) return 0;
  return pipe[id].after < 0 || pipe[pipe[id].after].started_by != 0;
endfunction

always @(posedge clk_i) begin
  if (rst_ni && pipe_on) begin
    // handshakes of the cycle that ends at this edge
    if (pipe_rd_cur >= 0 && req_o.ar_valid && rsp_i.ar_ready) begin
      pipe[pipe_rd_cur].taken = cycle;
      pipe_rd_wait.push_back(pipe_rd_cur);
      pipe_rd_cur = -1;
      req_o.ar_valid <= 1'b0;
    end
    if (pipe_wr_cur >= 0) begin
      if (req_o.aw_valid && rsp_i.aw_ready) begin
        pipe_aw_done = 1;
        req_o.aw_valid <= 1'b0;
      end
      if (req_o.w_valid && rsp_i.w_ready) begin
        pipe_w_done = 1;
        req_o.w_valid <= 1'b0;
      end
      if (pipe_aw_done && pipe_w_done) begin
        pipe[pipe_wr_cur].taken = cycle;
        pipe_wr_wait.push_back(pipe_wr_cur);
        pipe_wr_cur = -1;
      end
    end
    if (req_o.r_ready && rsp_i.r_valid) begin
      if (pipe_rd_wait.size() == 0) begin
        tb_fail("register R response with no read outstanding");
      end else begin
        automatic int id = pipe_rd_wait.pop_front();
        pipe[id].rdata = rsp_i.r_data;
        pipe[id].resp = rsp_i.r_resp;
        pipe[id].answered = cycle;
        if (pipe[id].started_by == 0) pipe[id].started_by = cycle;
        pipe[id].done = 1;
        accesses++;
      end
    end
    if (req_o.b_ready && rsp_i.b_valid) begin
      if (pipe_wr_wait.size() == 0) begin
        tb_fail("register B response with no write outstanding");
      end else begin
        automatic int id = pipe_wr_wait.pop_front();
        pipe[id].resp = rsp_i.b_resp;
        pipe[id].answered = cycle;
        if (pipe[id].started_by == 0) pipe[id].started_by = cycle;
        pipe[id].done = 1;
        accesses++;
      end
    end

    // a held access has started once its channel is ready again, or once a later one was taken
    foreach (pipe_rd_wait[i])
    if (pipe[pipe_rd_wait[i]].started_by == 0 && cycle > pipe[pipe_rd_wait[i]].taken &&
        (rsp_i.ar_ready || pipe[pipe_rd_wait[i]].done || i + 1 < pipe_rd_wait.size()))
      pipe[pipe_rd_wait[i]].started_by = cycle;
    foreach (pipe_wr_wait[i])
    if (pipe[pipe_wr_wait[i]].started_by == 0 && cycle > pipe[pipe_wr_wait[i]].taken &&
        ((rsp_i.aw_ready && rsp_i.w_ready) || pipe[pipe_wr_wait[i]].done || i + 1 < pipe_wr_wait.size()))
      pipe[pipe_wr_wait[i]].started_by = cycle;
    if (pipe_rd_wait.size() > pipe_most_rd) pipe_most_rd = pipe_rd_wait.size();
    if (pipe_wr_wait.size() > pipe_most_wr) pipe_most_wr = pipe_wr_wait.size();

    // next offers
    if (pipe_rd_cur < 0 && pipe_rd_q.size() > 0 && pipe_may_offer(pipe_rd_q[0])) begin
      pipe_rd_cur = pipe_rd_q.pop_front();
      pipe[pipe_rd_cur].offered = cycle;
      req_o.ar_addr  <= pipe[pipe_rd_cur].addr;
      req_o.ar_prot  <= '0;
      req_o.ar_valid <= 1'b1;
    end
    if (pipe_wr_cur < 0 && pipe_wr_q.size() > 0 && pipe_may_offer(pipe_wr_q[0])) begin
      pipe_wr_cur = pipe_wr_q.pop_front();
      pipe[pipe_wr_cur].offered = cycle;
      pipe_aw_done = 0;
      pipe_w_done = 0;
      req_o.aw_addr  <= pipe[pipe_wr_cur].addr;
      req_o.aw_prot  <= '0;
      req_o.w_data   <= pipe[pipe_wr_cur].data;
      req_o.w_strb   <= pipe[pipe_wr_cur].strb;
      req_o.aw_valid <= 1'b1;
      req_o.w_valid  <= 1'b1;
    end
    req_o.r_ready <= $urandom_range(99) < pipe_r_ready_pct;
    req_o.b_ready <= $urandom_range(99) < pipe_b_ready_pct;
  end
end
