// Switch egress queue with RED marking, in front of a bottleneck link

typedef struct {
  int unsigned qpn;
  int unsigned tc;
  int unsigned len;
  bit marked;
} vg_red_pkt_t;

typedef struct {
  longint unsigned due;
  int unsigned qpn;
  int unsigned tc;
  bit cnp;
} vg_red_return_t;

class vg_red_switch;
  vg_tb_state st;
  virtual vg_tb_if vif;
  vg_rxpipe rx;

  // RED on the instantaneous queue, in bytes
  real kmin = 25_000.0;
  real kmax = 1_000_000.0;
  real pmax = 0.01;

  // Bottleneck in bytes per cycle, and the one-way delay of marks and CNPs in cycles
  real drain_per_cycle = 75.075;
  int unsigned delay = 666;

  // Flows that go through the switch
  bit watched[int];

  vg_red_pkt_t queue[$];
  longint unsigned depth;
  real credit;
  vg_red_return_t returns[$];

  longint unsigned delivered[int];
  longint unsigned marked[int];
  longint unsigned cnps_returned[int];
  longint unsigned depth_max;
  real depth_sum;
  longint unsigned depth_samples;
  bit measuring;

  function new(vg_tb_state st, vg_rxpipe rx);
    this.st = st;
    this.rx = rx;
    vif = st.vif;
  endfunction

  function real mark_probability();
    if (real'(depth) <= kmin) return 0.0;
    if (real'(depth) >= kmax) return 1.0;
    return pmax * (real'(depth) - kmin) / (kmax - kmin);
  endfunction

  function void start_measure();
    measuring = 1'b1;
    depth_max = depth;
    depth_sum = 0.0;
    depth_samples = 0;
    foreach (delivered[q]) delivered[q] = 0;
  endfunction

  // Returns are kept in due order because every one has the same delay
  function void send_back(int unsigned qpn, int unsigned tc, bit cnp);
    vg_red_return_t r;
    r.due = vif.cycle + delay;
    r.qpn = qpn;
    r.tc  = tc;
    r.cnp = cnp;
    returns.push_back(r);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);

      // Arrivals from the grant port
      if (vif.gnt_valid && vif.gnt_ready && watched.exists(int'(vif.gnt.qpn))) begin
        vg_red_pkt_t p;
        p.qpn = vif.gnt.qpn;
        p.tc = vif.gnt.tc;
        p.len = vif.gnt.len;
        p.marked = ($urandom_range(999_999, 0) < int'(mark_probability() * 1_000_000.0));
        queue.push_back(p);
        depth += p.len;
      end

      // Bottleneck drain; an idle link keeps no credit
      credit += drain_per_cycle;
      while (queue.size() != 0 && credit >= real'(queue[0].len)) begin
        vg_red_pkt_t p = queue.pop_front();
        credit -= real'(p.len);
        depth -= p.len;
        if (!delivered.exists(p.qpn)) delivered[p.qpn] = 0;
        delivered[p.qpn] += p.len;
        if (p.marked) begin
          if (!marked.exists(p.qpn)) marked[p.qpn] = 0;
          marked[p.qpn]++;
          send_back(p.qpn, p.tc, 1'b0);
        end
      end
      if (queue.size() == 0 && credit > drain_per_cycle) credit = drain_per_cycle;

      // The receiver is this block in loopback: its CNP requests return as CNPs
      if (vif.cnp_valid && vif.cnp_ready && watched.exists(int'(vif.cnp.qpn))) begin
        if (!cnps_returned.exists(vif.cnp.qpn)) cnps_returned[vif.cnp.qpn] = 0;
        cnps_returned[vif.cnp.qpn]++;
        send_back(vif.cnp.qpn, vif.cnp.tc, 1'b1);
      end

      while (returns.size() != 0 && returns[0].due <= vif.cycle) begin
        vg_red_return_t r = returns.pop_front();
        rx.send(r.qpn, r.tc, !r.cnp, r.cnp);
      end

      if (measuring) begin
        if (depth > depth_max) depth_max = depth;
        depth_sum += real'(depth);
        depth_samples++;
      end
    end
  endtask
endclass
