// Software loads through the actuator port, scored with the port-fed model

class dr_adapt_port_loads_test extends dr_adapt_test_base;

  function new();
    super.new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    frame_length = 8192;
    basic_table(frame_length, 128, frame_length - 128, 3);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 1, 0);
      random_carriers(p);
    end
    arm_commit();
    start_strobes(2000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 600);

    // Immediate swaps in the middle of windows, on both paths
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < env.paths; p++) begin
        bit bank;
        bank = !model.path[p].dpd.active_bank;
        load_random_set(p, bank, 8'(round == 0 ? 8'h01 : $urandom_range(255, 1)), $urandom(),
                        $urandom());
        run_cycles($urandom_range(300, 1));
        dpd_commit(p, bank, 0);
      end
      run_cycles($urandom_range(2000, 200));
    end

    // A strobe swap, and writes refused while it is pending
    begin
      bit bank;
      bank = !model.path[0].dpd.active_bank;
      load_random_set(0, bank, 8'h07, 32'h0000_0321, 32'h0000_0123);
      dpd_commit(0, bank, 1);
      load_random_set(0, bank, 8'h01, 0, 0);
      wait_until(env.strobe.next_strobe() + 200);
      check(model.path[0].dpd.active_bank == bank, "strobe swap applied in the model");
      check_path_status(0);
    end
    run_cycles(1000);
    check(adapt.commit_count(0) >= 7, $sformatf("%0d commits seen on path 0", adapt.commit_count(0)
          ));
    check(adapt.port_refusals[0] > 0, "no refused request seen on path 0");
  endtask
endclass
