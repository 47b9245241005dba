// Reaction-point tests for byte epochs over many CNPs

class vg_rp_defect_tests extends vg_rp_tests;

  // Completions stay this far from their QP's CNPs, so the epoch they count under is known
  localparam int unsigned GUARD = 64;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_extra(string name);
    case (name)
      "rp_epoch_alias": test_epoch_alias();
      default: super.run_extra(name);
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Bursts of CNPs with no completion in between, each after a count left just short of B.
  // Every burst must restart the count, so the short completion after it gives no byte event.
  task automatic test_epoch_alias();
    localparam int unsigned B = 4096;
    localparam int unsigned SETTLE = 200;
    int unsigned bursts[7] = '{20, 100, 16, 32, 64, 128, 256};
    int unsigned qpns[$];
    vg_pkg::vg_class_param_t p = params(4095, 4095, B);
    bring_up();
    set_class(1, p);
    commit();
    create_qps(60, 1, 1, qpns);
    env.wait_cycles(SETTLE);
    log_cpl = 1'b1;

    foreach (bursts[k]) begin
      send_cnp(60);
      env.wait_cycles(SETTLE);
      send_completion(60, 2000);
      send_completion(60, B - 100 - 2000);
      env.wait_cycles(SETTLE);
      repeat (bursts[k]) begin
        send_cnp(60);
        env.wait_cycles(20);
      end
      env.wait_cycles(SETTLE);
      send_completion(60, 200);
      env.wait_cycles(SETTLE);
      send_completion(60, B);
      env.wait_cycles(SETTLE);
      st.progress();
    end
    wait_rx_drained();
    env.wait_cycles(SETTLE);
    check_no_overflow();
    expect_value("cnp_records", cnps_driven);
    option($sformatf("bytes %0d", GUARD));
    option("bytes_every_cnp");
    option("min_records 600");
  endtask
endclass
