// Shared testbench state: port bundle, error count, reset epochs and the QP table

class vg_tb_state;
  virtual vg_tb_if vif;
  int unsigned num_qp;
  int unsigned errors;
  int unsigned max_messages = 60;

  // Bumped when rst_ni falls, so that waiting tasks can give up
  int unsigned reset_epoch;

  longint unsigned progress_cycle;

  // Outputs in reset are checked by the reset tests only, so one fault does not fail them all
  bit check_reset_outputs;
  string wd = ".";

  // What the testbench believes the block holds
  bit created[int];
  int unsigned qp_tc[int];
  bit destroying[int];

  function new(virtual vg_tb_if vif, int unsigned num_qp);
    this.vif = vif;
    this.num_qp = num_qp;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= max_messages) $display("ERROR: cycle %0d: %s", vif.cycle, msg);
    else if (errors == max_messages + 1) $display("ERROR: further errors are not printed");
  endfunction

  // Monitors that can fire in every cycle print a few of each kind
  int unsigned repeats[string];

  function void error_kind(string kind, string msg);
    if (!repeats.exists(kind)) repeats[kind] = 0;
    repeats[kind]++;
    if (repeats[kind] <= 3) error(msg);
    else errors++;
    if (repeats[kind] == 3) $display("ERROR: further '%s' errors are counted, not printed", kind);
  endfunction

  function void note(string msg);
    $display("[%0d] %s", vif.cycle, msg);
  endfunction

  function void progress();
    progress_cycle = vif.cycle;
  endfunction

  function bit is_created(int unsigned qpn);
    return created.exists(qpn) && created[qpn];
  endfunction

  function bit is_destroying(int unsigned qpn);
    return destroying.exists(qpn) && destroying[qpn];
  endfunction

  function void forget_qps();
    created.delete();
    qp_tc.delete();
    destroying.delete();
  endfunction
endclass
